// Words in force of each integration, one array per lane. A lane writes the
// words at the dump that closes an integration, in the row of its slot and
// the integration's parity, and lnt_dump reads them back when it adds the
// closing partial sum. The parity alternates with every close of a channel,
// so the next close writes the other row while this one is still in flight.
module lnt_nco_words
  import lnt_pkg::*;
(
    input logic clk,

    // Closes of the three lanes
    input logic   [NUM_ENGINES-1:0]             write,
    input logic   [NUM_ENGINES-1:0][SLOT_W-1:0] write_slot,
    input logic   [NUM_ENGINES-1:0]             write_parity,
    input force_t [NUM_ENGINES-1:0]             write_words,

    lnt_words_if.source words
);

  localparam int unsigned ROWS = 2 * NUM_SLOTS;
  localparam int unsigned ROW_W = SLOT_W + 1;

  // Read address
  logic [ENGINE_W-1:0] read_engine;
  logic [ROW_W-1:0] read_row;
  logic [ENGINE_W-1:0] read_engine_q;
  force_t [NUM_ENGINES-1:0] read_words;

  assign read_engine = words.channel[CHAN_W-1:SLOT_W];
  assign read_row = {words.channel[SLOT_W-1:0], words.parity};

  // 16 rows of 247 bits stay under the 4,096-bit line, so each array is flops
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_lane
    localparam logic [ENGINE_W-1:0] ENGINE = ENGINE_W'(e);

    lnt_ram_1r1w #(
        .DEPTH(ROWS),
        .WIDTH($bits(force_t))
    ) u_words (
        .wr_clk   (clk),
        .wr_enable(write[e]),
        .wr_addr  ({write_slot[e], write_parity[e]}),
        .wr_data  (write_words[e]),
        .rd_clk   (clk),
        .rd_enable(words.read && (read_engine == ENGINE)),
        .rd_addr  (read_row),
        .rd_data  (read_words[e])
    );
  end

  always_ff @(posedge clk) begin
    if (words.read) begin
      read_engine_q <= read_engine;
    end
  end

  // Lane select
  always_comb begin
    words.data = read_words[0];
    for (int unsigned e = 1; e < NUM_ENGINES; e++) begin
      if (read_engine_q == ENGINE_W'(e)) begin
        words.data = read_words[e];
      end
    end
  end

endmodule
