// Assertions on the lookups and refill states of one lnt_code_prefetch engine
module lnt_code_prefetch_chk
  import lnt_pkg::*;
  import lnt_code_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lookup stage and its result
    input logic                                   s1_valid_q,
    input logic                                   s1_active,
    input logic   [     GEN_W-1:0]                s1_gen,
    input logic   [    SLOT_W-1:0]                s1_slot,
    input logic   [B1I_CHIP_W-1:0]                s1_b1i_chip_e,
    input logic   [B1I_CHIP_W-1:0]                s1_b1i_chip_p,
    input logic   [B1I_CHIP_W-1:0]                s1_b1i_chip_l,
    input logic   [B1C_CHIP_W-1:0]                s1_b1c_chip_e,
    input logic   [B1C_CHIP_W-1:0]                s1_b1c_chip_p,
    input logic   [B1C_CHIP_W-1:0]                s1_b1c_chip_l,
    input logic   [ NUM_SLOTS-1:0][    GEN_W-1:0] chan_gen,
    input logic   [ NUM_SLOTS-1:0][NUM_CODES-1:0] chan_active,
    input logic                                   out_valid,
    input chips_t                                 out_chips,

    // Buffers
    input logic        [BUFFER_CHIPS-1:0] data_q  [NUM_SLOTS][NUM_CODES],
    input logic        [  NUM_HALVES-1:0] valid_q [NUM_SLOTS][NUM_CODES],
    input logic        [BUFFER_TAG_W-1:0] tag_q   [NUM_SLOTS][NUM_CODES][NUM_HALVES],
    input half_state_e                    state_q [NUM_SLOTS][NUM_CODES][NUM_HALVES],
    input logic        [BUFFER_TAG_W-1:0] wanted_q[NUM_SLOTS][NUM_CODES][NUM_HALVES],

    // Refills
    input logic                         issue_valid,
    input half_ref_t                    issue_ref,
    input logic                         fill_valid,
    input half_ref_t                    fill_ref,
    input logic      [BUFFER_TAG_W-1:0] fill_tag,
    input logic                         clear_valid,
    input logic      [      SLOT_W-1:0] clear_slot
);

  logic [NUM_CODES-1:0][NUM_REPLICAS-1:0][CHIP_W-1:0] position;
  logic [NUM_CODES-1:0][NUM_REPLICAS-1:0] needed;
  logic [NUM_CODES-1:0][NUM_REPLICAS-1:0] in_window;
  logic [NUM_CODES-1:0][NUM_REPLICAS-1:0] window_chip;
  logic [NUM_CODES-1:0] active;
  logic [SLOT_W-1:0] slot;
  logic expect_underrun;
  logic expect_underrun_q;
  logic [NUM_CODES-1:0] expect_active_q;
  logic [NUM_CODES-1:0][NUM_REPLICAS-1:0] expect_hit_q;
  logic [NUM_CODES-1:0][NUM_REPLICAS-1:0] expect_chip_q;
  logic [NUM_CODES-1:0][NUM_REPLICAS-1:0] out_chip;
  half_state_e issue_state;
  half_state_e fill_state;
  logic [BUFFER_TAG_W-1:0] fill_wanted;
  logic [NUM_SLOTS-1:0][$clog2(FILL_LATENCY+2)-1:0] cleared_age_q;

  // Window seen by the lookup, worked out from the buffer state
  always_comb begin
    slot = s1_slot;
    position[CODE_B1I][REP_E] = CHIP_W'(s1_b1i_chip_e);
    position[CODE_B1I][REP_P] = CHIP_W'(s1_b1i_chip_p);
    position[CODE_B1I][REP_L] = CHIP_W'(s1_b1i_chip_l);
    position[CODE_PILOT][REP_E] = s1_b1c_chip_e;
    position[CODE_PILOT][REP_P] = s1_b1c_chip_p;
    position[CODE_PILOT][REP_L] = s1_b1c_chip_l;
    position[CODE_DATA] = '{default: s1_b1c_chip_p};
    needed = '{'{1'b0, 1'b1, 1'b0}, '{1'b1, 1'b1, 1'b1}, '{1'b1, 1'b1, 1'b1}};
    expect_underrun = 1'b0;
    for (int unsigned x = 0; x < NUM_CODES; x++) begin
      active[x] = s1_valid_q && s1_active && (s1_gen == chan_gen[slot]) && chan_active[slot][x];
      for (int unsigned r = 0; r < NUM_REPLICAS; r++) begin
        in_window[x][r] = valid_q[slot][x][position[x][r][OFFSET_W]] &&
            (tag_q[slot][x][position[x][r][OFFSET_W]] == position[x][r][CHIP_W-1:BUFFER_W]);
        window_chip[x][r] = data_q[slot][x][position[x][r][BUFFER_W-1:0]];
        if (active[x] && needed[x][r] && !in_window[x][r]) begin
          expect_underrun = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_underrun_q <= 1'b0;
      expect_active_q <= '0;
      expect_hit_q <= '0;
    end else begin
      expect_underrun_q <= expect_underrun;
      expect_active_q   <= active;
      for (int unsigned x = 0; x < NUM_CODES; x++) begin
        for (int unsigned r = 0; r < NUM_REPLICAS; r++) begin
          expect_hit_q[x][r] <= active[x] && needed[x][r] && in_window[x][r];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    expect_chip_q <= window_chip;
  end

  assign out_chip = '{
          '{1'b0, out_chips.data_p, 1'b0},
          '{out_chips.pilot_l, out_chips.pilot_p, out_chips.pilot_e},
          '{out_chips.b1i_l, out_chips.b1i_p, out_chips.b1i_e}
      };

  // Refill states met by the picker and by returning reads
  assign issue_state = state_q[issue_ref.slot][issue_ref.code][issue_ref.half];
  assign fill_state = state_q[fill_ref.slot][fill_ref.code][fill_ref.half];
  assign fill_wanted = wanted_q[fill_ref.slot][fill_ref.code][fill_ref.half];

  // Cycles since each slot was cleared by a start, while an old read may still land
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleared_age_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (clear_valid && (clear_slot == SLOT_W'(s))) begin
          cleared_age_q[s] <= ($clog2(FILL_LATENCY + 2))'(FILL_LATENCY + 1);
        end else if (cleared_age_q[s] != '0) begin
          cleared_age_q[s] <= cleared_age_q[s] - 1'b1;
        end
      end
    end
  end

  // Checks start one cycle after reset ends, because the sampled values of the
  // release edge still belong to the reset
  logic running_q;

  always_ff @(posedge clk) begin
    running_q <= rst_n;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !running_q);

  // A lookup hits the window unless the underrun bit is set
  a_activity :
  assert property (out_valid |-> {out_chips.data_active, out_chips.pilot_active, out_chips.b1i_active}
      == expect_active_q);

  a_underrun_iff_outside :
  assert property (out_valid |-> out_chips.underrun == expect_underrun_q);

  for (genvar x = 0; x < NUM_CODES; x++) begin : g_code
    for (genvar r = 0; r < NUM_REPLICAS; r++) begin : g_replica
      a_hit_chip :
      assert property (out_valid && expect_hit_q[x][r] |-> out_chip[x][r] == expect_chip_q[x][r]);
    end
  end

  a_issue_pending :
  assert property (issue_valid |-> issue_state == HALF_PENDING);

  // A read returns to the half that asked for it, unless a start cleared it
  a_fill_issued :
  assert property (fill_valid |-> (fill_state == HALF_ISSUED) || (fill_state == HALF_IDLE));

  a_fill_block :
  assert property (fill_valid && (fill_state == HALF_ISSUED) |-> fill_tag == fill_wanted);

  a_fill_dropped_after_clear :
  assert property (fill_valid && (fill_state == HALF_IDLE) |-> cleared_age_q[fill_ref.slot] != '0);

  c_fill_dropped :
  cover property (fill_valid && (fill_state == HALF_IDLE));

endmodule
