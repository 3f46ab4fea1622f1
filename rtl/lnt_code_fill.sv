// Refill picker: takes one pending buffer half per cycle, lowest engine, slot,
// code and half first, and turns it into a code SRAM read. Fixed priority is
// enough, because a served half cannot ask again before its channel has moved
// on by a block, which takes hundreds of cycles even at four times the nominal
// code rate. While hold is set nothing is picked, and the pending halves wait.
module lnt_code_fill
  import lnt_pkg::*;
  import lnt_code_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_ENGINES-1:0][NUM_SLOTS-1:0][NUM_CODES-1:0][NUM_HALVES-1:0] pending,
    input logic [NUM_ENGINES-1:0][NUM_SLOTS-1:0][NUM_CODES-1:0][NUM_HALVES-1:0][BUFFER_TAG_W-1:0] wanted,
    input logic [NUM_CHANNELS-1:0][NUM_CODES-1:0][CODE_ADDR_W-1:0] chan_base,

    // A host access has waited its limit: pick nothing until it is through
    input logic hold,

    output logic      [NUM_ENGINES-1:0] issue_valid,
    output half_ref_t                   issue_ref,

    output logic                        read_valid,
    output logic      [CODE_ADDR_W-1:0] read_addr,
    output fill_tag_t                   read_tag
);

  localparam int unsigned HALVES_PER_SLOT = NUM_CODES * NUM_HALVES;

  logic [NUM_ENGINES-1:0] engine_has;
  logic [NUM_ENGINES-1:0][NUM_SLOTS-1:0] slot_has;
  logic pick_found;
  logic [ENGINE_W-1:0] pick_engine;
  logic [SLOT_W-1:0] pick_slot;
  logic [HALVES_PER_SLOT-1:0] pick_halves;
  code_e pick_code;
  logic pick_half;

  logic pick_valid_q;
  logic [ENGINE_W-1:0] pick_engine_q;
  half_ref_t pick_ref_q;

  logic [BUFFER_TAG_W-1:0] pick_tag;
  logic [CODE_ADDR_W-1:0] pick_base;
  logic read_valid_q;
  fill_tag_t read_tag_q;
  logic [CODE_ADDR_W-1:0] read_base_q;

  // Pick
  always_comb begin
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        slot_has[e][s] = |pending[e][s];
      end
      engine_has[e] = |slot_has[e];
    end

    pick_found  = |engine_has && !hold;
    pick_engine = '0;
    for (int unsigned i = 1; i <= NUM_ENGINES; i++) begin
      if (engine_has[NUM_ENGINES-i]) begin
        pick_engine = ENGINE_W'(NUM_ENGINES - i);
      end
    end

    pick_slot = '0;
    for (int unsigned i = 1; i <= NUM_SLOTS; i++) begin
      if (slot_has[pick_engine][NUM_SLOTS-i]) begin
        pick_slot = SLOT_W'(NUM_SLOTS - i);
      end
    end

    pick_halves = HALVES_PER_SLOT'(pending[pick_engine][pick_slot]);
    pick_code   = CODE_B1I;
    pick_half   = 1'b0;
    for (int unsigned i = 1; i <= HALVES_PER_SLOT; i++) begin
      if (pick_halves[HALVES_PER_SLOT-i]) begin
        pick_code = code_e'((HALVES_PER_SLOT - i) / NUM_HALVES);
        pick_half = 1'((HALVES_PER_SLOT - i) % NUM_HALVES);
      end
    end
  end

  always_comb begin
    issue_valid = '0;
    issue_valid[pick_engine] = pick_found;
  end

  assign issue_ref = '{slot: pick_slot, code: pick_code, half: pick_half};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
    end else begin
      pick_valid_q <= pick_found;
    end
  end

  always_ff @(posedge clk) begin
    pick_engine_q <= pick_engine;
    pick_ref_q <= issue_ref;
  end

  // Block and code base of the pick
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= pick_valid_q;
    end
  end

  always_comb begin
    pick_tag  = '0;
    pick_base = '0;
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
        for (int unsigned x = 0; x < NUM_CODES; x++) begin
          if ((pick_engine_q == ENGINE_W'(e)) && (pick_ref_q.slot == SLOT_W'(s)) &&
              (pick_ref_q.code == code_e'(x))) begin
            pick_tag  = wanted[e][s][x][pick_ref_q.half];
            pick_base = chan_base[e*NUM_SLOTS+s][x];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    read_tag_q.engine <= pick_engine_q;
    read_tag_q.target <= pick_ref_q;
    read_tag_q.tag <= pick_tag;
    read_base_q <= pick_base;
  end

  // Word address, taken by the port in this cycle
  assign read_valid = read_valid_q;
  assign read_addr  = read_base_q + CODE_ADDR_W'(read_tag_q.tag);
  assign read_tag   = read_tag_q;

endmodule
