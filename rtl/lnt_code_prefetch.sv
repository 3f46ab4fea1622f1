// Prefetch buffers and chip lookup of one correlator engine. Each of the
// engine's eight channels has a 32-chip buffer per code, kept as two 16-chip
// halves that hold neighbouring blocks of the code. A slot record is registered,
// looked up in its channel's buffers in the next cycle and leaves with its
// chips. The same lookup keeps the prompt's block in one half and, in the other,
// the block the late replica still sits in or else the block after the prompt's.
module lnt_code_prefetch
  import lnt_pkg::*;
  import lnt_code_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot stream
    input  logic  in_valid,
    input  slot_t in_slot,
    output logic  out_valid,
    output slot_t out_slot,
    output logic  underrun,

    // Channel state taken at the last start
    input logic [NUM_SLOTS-1:0][    GEN_W-1:0] chan_gen,
    input logic [NUM_SLOTS-1:0][NUM_CODES-1:0] chan_active,

    // Start fill
    input  logic                                                   clear_valid,
    input  logic [   SLOT_W-1:0]                                   clear_slot,
    input  logic                                                   set_valid,
    input  logic [   SLOT_W-1:0]                                   set_slot,
    input  logic [NUM_CODES-1:0][NUM_HALVES-1:0]                   set_mask,
    input  logic [NUM_CODES-1:0][NUM_HALVES-1:0][BUFFER_TAG_W-1:0] set_tag,
    output logic [NUM_SLOTS-1:0]                                   slot_busy,

    // Refills
    output logic [NUM_SLOTS-1:0][NUM_CODES-1:0][NUM_HALVES-1:0] pending,
    output logic [NUM_SLOTS-1:0][NUM_CODES-1:0][NUM_HALVES-1:0][BUFFER_TAG_W-1:0] wanted,
    input logic issue_valid,
    input half_ref_t issue_ref,
    input logic fill_valid,
    input half_ref_t fill_ref,
    input logic [BUFFER_TAG_W-1:0] fill_tag,
    input logic [HALF_CHIPS-1:0] fill_chips
);

  typedef logic [NUM_CODES-1:0][NUM_REPLICAS-1:0][CHIP_W-1:0] positions_t;
  typedef logic [NUM_CODES-1:0][NUM_REPLICAS-1:0] replica_bits_t;

  // Data needs only its prompt
  localparam replica_bits_t NEEDED = {3'b010, 3'b111, 3'b111};

  function automatic positions_t chip_positions(
      logic [B1I_CHIP_W-1:0] b1i_early, logic [B1I_CHIP_W-1:0] b1i_prompt,
      logic [B1I_CHIP_W-1:0] b1i_late, logic [B1C_CHIP_W-1:0] b1c_early,
      logic [B1C_CHIP_W-1:0] b1c_prompt, logic [B1C_CHIP_W-1:0] b1c_late);
    positions_t result;
    result[CODE_B1I][REP_E] = CHIP_W'(b1i_early);
    result[CODE_B1I][REP_P] = CHIP_W'(b1i_prompt);
    result[CODE_B1I][REP_L] = CHIP_W'(b1i_late);
    result[CODE_PILOT][REP_E] = b1c_early;
    result[CODE_PILOT][REP_P] = b1c_prompt;
    result[CODE_PILOT][REP_L] = b1c_late;
    result[CODE_DATA] = '{default: b1c_prompt};
    return result;
  endfunction

  // Buffers
  logic [BUFFER_CHIPS-1:0] data_q[NUM_SLOTS][NUM_CODES];
  logic [NUM_HALVES-1:0] valid_q[NUM_SLOTS][NUM_CODES];
  logic [BUFFER_TAG_W-1:0] tag_q[NUM_SLOTS][NUM_CODES][NUM_HALVES];
  half_state_e state_q[NUM_SLOTS][NUM_CODES][NUM_HALVES];
  logic [BUFFER_TAG_W-1:0] wanted_q[NUM_SLOTS][NUM_CODES][NUM_HALVES];
  replica_bits_t hold_q[NUM_SLOTS];

  // Lookup stage
  logic s1_valid_q;
  slot_t s1_slot_q;
  logic [NUM_CODES-1:0][BUFFER_TAG_W-1:0] s1_other_tag_q;

  positions_t in_positions;
  logic [NUM_CODES-1:0][BUFFER_TAG_W-1:0] in_other_tag;

  positions_t positions;
  logic [SLOT_W-1:0] look_slot;
  logic [NUM_CODES-1:0] use_code;
  replica_bits_t hit;
  replica_bits_t value;
  replica_bits_t miss;
  replica_bits_t chip;
  logic [NUM_CODES-1:0][NUM_HALVES-1:0] request;
  logic [NUM_CODES-1:0][NUM_HALVES-1:0][BUFFER_TAG_W-1:0] request_tag;
  chips_t chips;
  slot_t out_record;
  logic [NUM_SLOTS-1:0][NUM_CODES-1:0][NUM_HALVES-1:0] issue_hit;
  logic [NUM_SLOTS-1:0][NUM_CODES-1:0][NUM_HALVES-1:0] fill_hit;

  // Block wanted in the other half, worked out before the lookup. While the
  // late replica trails into the block before the prompt's, that block stays.
  always_comb begin
    logic [BLOCK_W-1:0] prompt_block;
    in_positions = chip_positions(
      in_slot.b1i_chip_e,
      in_slot.b1i_chip_p,
      in_slot.b1i_chip_l,
      in_slot.b1c_chip_e,
      in_slot.b1c_chip_p,
      in_slot.b1c_chip_l
    );
    for (int unsigned x = 0; x < NUM_CODES; x++) begin
      prompt_block = in_positions[x][REP_P][CHIP_W-1:OFFSET_W];
      if (in_positions[x][REP_L][CHIP_W-1:OFFSET_W] != prompt_block) begin
        in_other_tag[x] = in_positions[x][REP_L][CHIP_W-1:BUFFER_W];
      end else if (prompt_block == last_block(code_e'(x))) begin
        in_other_tag[x] = '0;
      end else begin
        in_other_tag[x] = BUFFER_TAG_W'((prompt_block + 1'b1) >> 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_slot_q <= in_slot;
    s1_other_tag_q <= in_other_tag;
  end

  // Chip lookup
  assign positions = chip_positions(
      s1_slot_q.b1i_chip_e,
      s1_slot_q.b1i_chip_p,
      s1_slot_q.b1i_chip_l,
      s1_slot_q.b1c_chip_e,
      s1_slot_q.b1c_chip_p,
      s1_slot_q.b1c_chip_l
  );
  assign look_slot = s1_slot_q.slot;

  always_comb begin
    logic [CHIP_W-1:0] position;
    logic half;
    for (int unsigned x = 0; x < NUM_CODES; x++) begin
      use_code[x] = s1_valid_q && s1_slot_q.active && (s1_slot_q.gen == chan_gen[look_slot]) &&
          chan_active[look_slot][x];
      for (int unsigned r = 0; r < NUM_REPLICAS; r++) begin
        position = positions[x][r];
        half = position[OFFSET_W];
        hit[x][r] = valid_q[look_slot][x][half] &&
            (tag_q[look_slot][x][half] == position[CHIP_W-1:BUFFER_W]);
        value[x][r] = data_q[look_slot][x][position[BUFFER_W-1:0]];
        miss[x][r] = use_code[x] && NEEDED[x][r] && !hit[x][r];
        if (!use_code[x] || !NEEDED[x][r]) begin
          chip[x][r] = 1'b0;
        end else if (hit[x][r]) begin
          chip[x][r] = value[x][r];
        end else begin
          chip[x][r] = hold_q[look_slot][x][r];
        end
      end
    end
  end

  // Refill requests for the prompt's half and the other one
  always_comb begin
    logic [CHIP_W-1:0] prompt;
    logic own;
    logic other;
    for (int unsigned x = 0; x < NUM_CODES; x++) begin
      prompt = positions[x][REP_P];
      own = prompt[OFFSET_W];
      other = !own;
      request[x] = '0;
      request_tag[x][own] = prompt[CHIP_W-1:BUFFER_W];
      request_tag[x][other] = s1_other_tag_q[x];
      if (use_code[x] && !hit[x][REP_P] && (state_q[look_slot][x][own] == HALF_IDLE)) begin
        request[x][own] = 1'b1;
      end
      if (use_code[x] &&
          !(valid_q[look_slot][x][other] && (tag_q[look_slot][x][other] == s1_other_tag_q[x])) &&
          (state_q[look_slot][x][other] == HALF_IDLE)) begin
        request[x][other] = 1'b1;
      end
    end
  end

  // Halves named by the picker and by a returning read
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      for (int unsigned x = 0; x < NUM_CODES; x++) begin
        for (int unsigned h = 0; h < NUM_HALVES; h++) begin
          issue_hit[s][x][h] = issue_valid && (issue_ref.slot == SLOT_W'(s)) &&
              (issue_ref.code == code_e'(x)) && (issue_ref.half == h[0]);
          fill_hit[s][x][h] = fill_valid && (fill_ref.slot == SLOT_W'(s)) &&
              (fill_ref.code == code_e'(x)) && (fill_ref.half == h[0]) &&
              (state_q[s][x][h] == HALF_ISSUED);
        end
      end
    end
  end

  // Half states and tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        for (int unsigned x = 0; x < NUM_CODES; x++) begin
          valid_q[s][x] <= '0;
          for (int unsigned h = 0; h < NUM_HALVES; h++) begin
            state_q[s][x][h] <= HALF_IDLE;
            tag_q[s][x][h] <= '0;
            wanted_q[s][x][h] <= '0;
          end
        end
      end
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        for (int unsigned x = 0; x < NUM_CODES; x++) begin
          for (int unsigned h = 0; h < NUM_HALVES; h++) begin
            if (clear_valid && (clear_slot == SLOT_W'(s))) begin
              state_q[s][x][h] <= HALF_IDLE;
              valid_q[s][x][h] <= 1'b0;
            end else if (set_valid && (set_slot == SLOT_W'(s)) && set_mask[x][h]) begin
              state_q[s][x][h]  <= HALF_PENDING;
              wanted_q[s][x][h] <= set_tag[x][h];
            end else if ((look_slot == SLOT_W'(s)) && request[x][h]) begin
              state_q[s][x][h]  <= HALF_PENDING;
              wanted_q[s][x][h] <= request_tag[x][h];
            end else if (issue_hit[s][x][h]) begin
              state_q[s][x][h] <= HALF_ISSUED;
            end else if (fill_hit[s][x][h]) begin
              state_q[s][x][h] <= HALF_IDLE;
              valid_q[s][x][h] <= 1'b1;
              tag_q[s][x][h]   <= fill_tag;
            end
          end
        end
      end
    end
  end

  // Buffer chips
  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      for (int unsigned x = 0; x < NUM_CODES; x++) begin
        for (int unsigned h = 0; h < NUM_HALVES; h++) begin
          if (fill_hit[s][x][h]) begin
            data_q[s][x][h*HALF_CHIPS+:HALF_CHIPS] <= fill_chips;
          end
        end
      end
    end
  end

  // Last valid chip of each replica, used when a chip is missing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        hold_q[s] <= '0;
      end
    end else begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        if (clear_valid && (clear_slot == SLOT_W'(s))) begin
          hold_q[s] <= '0;
        end else if (look_slot == SLOT_W'(s)) begin
          for (int unsigned x = 0; x < NUM_CODES; x++) begin
            for (int unsigned r = 0; r < NUM_REPLICAS; r++) begin
              if (use_code[x] && NEEDED[x][r] && hit[x][r]) begin
                hold_q[s][x][r] <= value[x][r];
              end
            end
          end
        end
      end
    end
  end

  // Record out
  always_comb begin
    chips = '0;
    chips.b1i_e = chip[CODE_B1I][REP_E];
    chips.b1i_p = chip[CODE_B1I][REP_P];
    chips.b1i_l = chip[CODE_B1I][REP_L];
    chips.pilot_e = chip[CODE_PILOT][REP_E];
    chips.pilot_p = chip[CODE_PILOT][REP_P];
    chips.pilot_l = chip[CODE_PILOT][REP_L];
    chips.data_p = chip[CODE_DATA][REP_P];
    chips.b1i_active = use_code[CODE_B1I];
    chips.pilot_active = use_code[CODE_PILOT];
    chips.data_active = use_code[CODE_DATA];
    chips.underrun = |miss;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      underrun  <= 1'b0;
    end else begin
      out_valid <= s1_valid_q;
      underrun  <= |miss;
    end
  end

  always_comb begin
    out_record = s1_slot_q;
    out_record.chips = chips;
  end

  always_ff @(posedge clk) begin
    out_slot <= out_record;
  end

  // Refill state seen by the picker and the start logic
  always_comb begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      slot_busy[s] = 1'b0;
      for (int unsigned x = 0; x < NUM_CODES; x++) begin
        for (int unsigned h = 0; h < NUM_HALVES; h++) begin
          pending[s][x][h] = state_q[s][x][h] == HALF_PENDING;
          wanted[s][x][h] = wanted_q[s][x][h];
          slot_busy[s] = slot_busy[s] || (state_q[s][x][h] != HALF_IDLE);
        end
      end
    end
  end

endmodule
