// Record FIFO of 1,024 words with a side queue of record types. Space is
// reserved for a whole record when the formatter admits it, and the type of a
// record is queued with its last word, so a type at the head always stands
// for a record whose words are all in the RAM. The read side takes words one
// at a time for bursts and frees the words of a dropped record in one step.
// The peak register follows the highest level since the host last wrote it.
module lnt_dma_recfifo
  import lnt_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Space
    input  logic        reserve,
    input  rec_len_t    reserve_words,
    output fifo_level_t free_words,

    // Peak level
    input  logic        peak_clear,
    output fifo_level_t peak_words,

    // Words in
    input logic      word_valid,
    input word_t     word_data,
    input logic      word_last,
    input rec_type_e word_type,

    // Record types out
    output logic      type_valid,
    output rec_type_e type_head,
    input  logic      type_pop,

    // Words out, data one cycle after the read
    input  logic   read_issue,
    input  logic   skip,
    input  beats_t skip_words,
    output word_t  read_data
);

  localparam int unsigned TYPE_DEPTH = FIFO_DEPTH / MIN_RECORD_WORDS;
  localparam int unsigned TYPE_PTR_W = $clog2(TYPE_DEPTH);
  localparam int unsigned TYPE_LEVEL_W = $clog2(TYPE_DEPTH + 1);
  localparam int unsigned TYPE_W = $bits(rec_type_e);

  fifo_level_t level_q;
  fifo_level_t level_next;
  fifo_level_t peak_q;
  fifo_level_t reserved;
  fifo_level_t freed;
  logic [FIFO_PTR_W-1:0] write_ptr_q;
  logic [FIFO_PTR_W-1:0] read_ptr_q;

  logic [TYPE_PTR_W-1:0] type_write_ptr_q;
  logic [TYPE_PTR_W-1:0] type_read_ptr_q;
  logic [TYPE_LEVEL_W-1:0] type_stored_q;
  logic type_push;
  logic type_read;
  logic type_inflight_q;
  logic [TYPE_W-1:0] type_load;
  logic type_head_valid_q;
  rec_type_e type_head_q;

  // Space accounting. The level counts reserved words, so it runs ahead of the
  // words actually written.
  assign reserved = reserve ? FIFO_LEVEL_W'(reserve_words) : '0;
  assign freed = skip ? FIFO_LEVEL_W'(skip_words) : FIFO_LEVEL_W'(read_issue);
  assign free_words = FIFO_LEVEL_W'(FIFO_DEPTH) - level_q;
  assign level_next = level_q + reserved - freed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q <= '0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
    end else begin
      level_q <= level_next;
      if (word_valid) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (skip) begin
        read_ptr_q <= read_ptr_q + FIFO_PTR_W'(skip_words);
      end else if (read_issue) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
    end
  end

  // Peak level. A clear restarts the peak from the level of the same cycle, so
  // the peak never reads below the words held, as a counter keeps the
  // increment that meets its clear.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      peak_q <= '0;
    end else if (peak_clear || (level_next > peak_q)) begin
      peak_q <= level_next;
    end
  end

  assign peak_words = peak_q;

  // Word storage
  lnt_ram_1r1w #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(WORD_W)
  ) u_words (
      .wr_clk   (clk),
      .wr_enable(word_valid),
      .wr_addr  (write_ptr_q),
      .wr_data  (word_data),
      .rd_clk   (clk),
      .rd_enable(read_issue),
      .rd_addr  (read_ptr_q),
      .rd_data  (read_data)
  );

  // Record types, one per complete record
  assign type_push = word_valid && word_last;
  assign type_read = (type_stored_q != '0) && !type_inflight_q && (!type_head_valid_q || type_pop);

  lnt_ram_1r1w #(
      .DEPTH(TYPE_DEPTH),
      .WIDTH(TYPE_W)
  ) u_types (
      .wr_clk   (clk),
      .wr_enable(type_push),
      .wr_addr  (type_write_ptr_q),
      .wr_data  (word_type),
      .rd_clk   (clk),
      .rd_enable(type_read),
      .rd_addr  (type_read_ptr_q),
      .rd_data  (type_load)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      type_write_ptr_q <= '0;
      type_read_ptr_q <= '0;
      type_stored_q <= '0;
      type_inflight_q <= 1'b0;
      type_head_valid_q <= 1'b0;
      type_head_q <= REC_NONE;
    end else begin
      if (type_push) begin
        type_write_ptr_q <= type_write_ptr_q + 1'b1;
      end
      if (type_read) begin
        type_read_ptr_q <= type_read_ptr_q + 1'b1;
      end
      type_stored_q   <= type_stored_q + TYPE_LEVEL_W'(type_push) - TYPE_LEVEL_W'(type_read);
      type_inflight_q <= type_read;
      if (type_inflight_q) begin
        type_head_valid_q <= 1'b1;
        type_head_q <= rec_type_e'(type_load);
      end else if (type_pop) begin
        type_head_valid_q <= 1'b0;
      end
    end
  end

  assign type_valid = type_head_valid_q;
  assign type_head  = type_head_q;

endmodule
