// Sequential replica reader over the code copy. It walks the half-tick
// positions of the code, one per advance, and keeps the word of the current
// position and the word after it, so an advance every cycle never waits for
// the RAM.
module lnt_acq_feed
  import lnt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Position control
    input  logic             boc,
    input  logic             seek,
    input  logic [HYP_W-1:0] seek_pos,
    input  logic             advance,
    output logic             ready,
    output logic             value,

    // Code RAM reads
    output logic                       rd_req,
    output logic [CODE_RAM_ADDR_W-1:0] rd_addr,
    input  logic                       rd_grant,
    input  logic                       rd_valid,
    input  logic [    CODE_WORD_W-1:0] rd_data
);

  logic [HYP_W-1:0] pos_q;
  logic [HYP_W-1:0] pos_next;
  logic [HYP_W-1:0] last_pos;
  logic [CODE_RAM_ADDR_W-1:0] last_word;
  logic [CODE_RAM_ADDR_W-1:0] word_now;
  logic [CODE_RAM_ADDR_W-1:0] word_next;
  logic [CHIP_BIT_W-1:0] chip_bit;
  logic word_change;

  logic [CODE_WORD_W-1:0] cur_word_q;
  logic [CODE_WORD_W-1:0] next_word_q;
  logic cur_valid_q;
  logic next_valid_q;
  logic [CODE_RAM_ADDR_W-1:0] cur_addr_q;
  logic [CODE_RAM_ADDR_W-1:0] next_addr_q;
  logic read_busy_q;
  logic read_for_next_q;
  logic fill;

  assign last_pos = boc ? HYP_W'(HYPS_B1C - 1) : HYP_W'(HYPS_B1I - 1);
  assign last_word = boc ? CODE_RAM_ADDR_W'(CODE_WORDS_B1C - 1) :
      CODE_RAM_ADDR_W'(CODE_WORDS_B1I - 1);

  // Chip of a position: tick = pos / 2, and a B1C chip spans two ticks
  function automatic logic [CODE_RAM_ADDR_W-1:0] word_of(logic [HYP_W-1:0] pos, logic use_boc);
    return CODE_RAM_ADDR_W'(pos >> (use_boc ? CHIP_BIT_W + 2 : CHIP_BIT_W + 1));
  endfunction

  assign pos_next = (pos_q == last_pos) ? '0 : pos_q + 1'b1;
  assign word_now = word_of(pos_q, boc);
  assign word_next = word_of(pos_next, boc);
  assign word_change = word_next != word_now;
  assign chip_bit = boc ? pos_q[2+:CHIP_BIT_W] : pos_q[1+:CHIP_BIT_W];

  // A set bit is a chip of -1. The BOC(1,1) sign is -1 on odd ticks.
  assign value = cur_word_q[chip_bit] ^ (boc && pos_q[1]);
  assign ready = cur_valid_q && next_valid_q;

  // Position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pos_q <= '0;
    end else if (seek) begin
      pos_q <= seek_pos;
    end else if (advance) begin
      pos_q <= pos_next;
    end
  end

  // Word reads, the current word first
  assign rd_req = !read_busy_q && (!cur_valid_q || !next_valid_q) && !seek;
  assign rd_addr = !cur_valid_q ? cur_addr_q : next_addr_q;
  // A read returns in the cycle after its grant, and a seek in that cycle
  // drops it
  assign fill = rd_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_busy_q <= 1'b0;
      read_for_next_q <= 1'b0;
    end else if (rd_req && rd_grant) begin
      read_busy_q <= 1'b1;
      read_for_next_q <= cur_valid_q;
    end else if (rd_valid) begin
      read_busy_q <= 1'b0;
    end
  end

  // Words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid_q  <= 1'b0;
      next_valid_q <= 1'b0;
      cur_addr_q   <= '0;
      next_addr_q  <= '0;
    end else if (seek) begin
      cur_valid_q  <= 1'b0;
      next_valid_q <= 1'b0;
      cur_addr_q   <= word_of(seek_pos, boc);
      next_addr_q  <= (word_of(seek_pos, boc) == last_word) ? '0 : word_of(seek_pos, boc) + 1'b1;
    end else if (advance && word_change) begin
      cur_valid_q  <= next_valid_q;
      next_valid_q <= 1'b0;
      cur_addr_q   <= word_next;
      next_addr_q  <= (word_next == last_word) ? '0 : word_next + 1'b1;
    end else if (fill) begin
      if (read_for_next_q) begin
        next_valid_q <= 1'b1;
      end else begin
        cur_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && word_change) begin
      cur_word_q <= next_word_q;
    end else if (fill && !read_for_next_q) begin
      cur_word_q <= rd_data;
    end
    if (fill && read_for_next_q) begin
      next_word_q <= rd_data;
    end
  end

endmodule
