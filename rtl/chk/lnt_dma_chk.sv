// Assertions on lnt_dma: AXI4 write-channel rules, burst placement, record
// FIFO accounting against a model of its contents, and the input handshakes
module lnt_dma_chk
  import lnt_pkg::*;
  import lnt_dma_pkg::*;
#(
    parameter int unsigned AXI_ID_W   = 4,
    parameter int unsigned AXI_LEN_W  = 8,
    parameter int unsigned AXI_STRB_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Record inputs
    input logic      meas_valid,
    input logic      meas_ready,
    input meas_rec_t meas,
    input logic      sym_valid,
    input logic      sym_ready,
    input sym_t      sym,
    input logic      dump_valid,
    input logic      dump_ready,
    input intg_t     dump,

    // Formatter sequencing
    input logic format_ack,
    input logic format_end,

    // AXI4 write channels
    input logic                   awvalid,
    input logic                   awready,
    input logic  [  AXI_ID_W-1:0] awid,
    input addr_t                  awaddr,
    input logic  [ AXI_LEN_W-1:0] awlen,
    input logic  [           2:0] awsize,
    input logic  [           1:0] awburst,
    input logic  [   CACHE_W-1:0] awcache,
    input logic  [    PROT_W-1:0] awprot,
    input logic                   wvalid,
    input logic                   wready,
    input word_t                  wdata,
    input logic  [AXI_STRB_W-1:0] wstrb,
    input logic                   wlast,
    input logic                   bready,

    // Planner
    input logic      [      NUM_RINGS-1:0] sample,
    input addr_t     [      NUM_RINGS-1:0] ring_base,
    input ring_ptr_t [      NUM_RINGS-1:0] ring_size,
    input logic      [AXI_LEN_FIELD_W-1:0] max_len,
    input beats_t                          beat_limit,
    input logic                            aw_push,
    input ring_t                           aw_ring,
    input addr_t                           aw_addr,
    input logic      [AXI_LEN_FIELD_W-1:0] aw_len,

    // Record FIFO
    input fifo_level_t fifo_level,
    input fifo_level_t fifo_peak,
    input logic        peak_clear,
    input logic        word_valid,
    input word_t       word_data,
    input logic        read_issue,
    input logic        skip,
    input beats_t      skip_words,
    input word_t       read_data
);

  localparam int unsigned BOARD_DEPTH = 64;

  default clocking cb @(posedge clk);
  endclocking

  // Input handshakes. The formatter reads a record word by word while it is
  // offered, so a source that changes it before the acknowledge garbles it.
  // The hold properties take the reset sampled high as well, since at the edge
  // that ends a one-cycle reset the disable term already sees it released.
  a_meas_hold :
  assert property (disable iff (!rst_n)
      rst_n && meas_valid && !meas_ready |=> meas_valid && $stable(meas));

  a_sym_hold :
  assert property (disable iff (!rst_n)
      rst_n && sym_valid && !sym_ready |=> sym_valid && $stable(sym));

  a_dump_hold :
  assert property (disable iff (!rst_n)
      rst_n && dump_valid && !dump_ready |=> dump_valid && $stable(dump));

  a_ready_with_valid :
  assert property (disable iff (!rst_n)
      (!meas_ready || meas_valid) && (!sym_ready || sym_valid) && (!dump_ready || dump_valid));

  // The formatter decides its acknowledge a cycle ahead, and it must come
  // exactly with the last word of a record or with its refusal
  a_format_ack :
  assert property (disable iff (!rst_n) format_ack == format_end);

  // Address channel
  a_aw_hold :
  assert property (disable iff (!rst_n) rst_n && awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ));

  a_aw_fields :
  assert property (disable iff (!rst_n) awvalid |->
      (awsize == AXI_SIZE_WORD) && (awburst == AXI_BURST_INCR) &&
      (awlen < AXI_LEN_W'(MAX_BEATS)) && (awaddr[WORD_BYTES_LOG2-1:0] == '0) &&
      (awid < AXI_ID_W'(NUM_RINGS)));

  a_aw_4k :
  assert property (disable iff (!rst_n) awvalid |->
      (BOUNDARY_LOG2 + 1)'(awaddr[BOUNDARY_LOG2-1:WORD_BYTES_LOG2]) + (BOUNDARY_LOG2 + 1)'(awlen) <
      (BOUNDARY_LOG2 + 1)'(BOUNDARY_WORDS));

  // Data channel
  a_w_hold :
  assert property (disable iff (!rst_n) rst_n && wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));

  a_w_strobe :
  assert property (disable iff (!rst_n) wvalid |-> wstrb == '1);

  // Reset. Valid outputs drop in the first reset cycle, and bready is high
  // whenever the core is out of reset.
  a_reset_quiet :
  assert property (!rst_n |=> !awvalid && !wvalid && !bready);

  a_bready :
  assert property (rst_n && $past(rst_n) |-> bready);

  // Burst lengths against wlast. Write data may run ahead of its address, so
  // both sides are recorded and compared in burst order.
  int unsigned aw_count_q;
  int unsigned w_count_q;
  int unsigned w_beat_q;
  logic [AXI_LEN_W-1:0] aw_lens_q[BOARD_DEPTH];
  int unsigned w_lens_q[BOARD_DEPTH];
  logic aw_take;
  logic w_take;
  logic w_len_known;
  logic [AXI_LEN_W-1:0] w_known_len;
  int unsigned awlen_value;

  assign aw_take = awvalid && awready;
  assign w_take = wvalid && wready;
  assign w_len_known = aw_count_q > w_count_q;
  assign w_known_len = aw_lens_q[w_count_q%BOARD_DEPTH];
  assign awlen_value = 32'(awlen);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count_q <= 0;
      w_count_q  <= 0;
      w_beat_q   <= 0;
    end else begin
      if (aw_take) begin
        aw_lens_q[aw_count_q%BOARD_DEPTH] <= awlen;
        aw_count_q <= aw_count_q + 1;
      end
      if (w_take) begin
        if (wlast) begin
          w_lens_q[w_count_q%BOARD_DEPTH] <= w_beat_q + 1;
          w_count_q <= w_count_q + 1;
          w_beat_q <= 0;
        end else begin
          w_beat_q <= w_beat_q + 1;
        end
      end
    end
  end

  a_wlast_on_last_beat :
  assert property (disable iff (!rst_n) w_take && w_len_known |->
      wlast == (w_beat_q == 32'(w_known_len)));

  a_w_ahead_length :
  assert property (disable iff (!rst_n) aw_take && (w_count_q > aw_count_q) |->
      w_lens_q[aw_count_q%BOARD_DEPTH] == awlen_value + 1);

  a_w_ahead_open :
  assert property (disable iff (!rst_n) aw_take && (w_count_q == aw_count_q) |->
      w_beat_q <= awlen_value);

  a_w_ahead_bounded :
  assert property (disable iff (!rst_n) w_count_q < aw_count_q + BOARD_DEPTH / 2);

  // Burst placement, against the ring settings seen by the record's room check
  addr_t [NUM_RINGS-1:0] seen_base_q;
  ring_ptr_t [NUM_RINGS-1:0] seen_size_q;
  logic [ADDR_W:0] push_end;
  logic [ADDR_W:0] ring_end;

  always_ff @(posedge clk) begin
    for (int unsigned r = 0; r < NUM_RINGS; r++) begin
      if (sample[r]) begin
        seen_base_q[r] <= ring_base[r];
        seen_size_q[r] <= ring_size[r];
      end
    end
  end

  assign push_end = (ADDR_W + 1)'(aw_addr) +
      (ADDR_W + 1)'({({1'b0, aw_len} + 5'd1), WORD_BYTES_LOG2'(0)});
  assign ring_end = (ADDR_W + 1)'(seen_base_q[aw_ring]) +
      (ADDR_W + 1)'({seen_size_q[aw_ring], WORD_BYTES_LOG2'(0)});

  a_burst_limit :
  assert property (disable iff (!rst_n) aw_push |-> aw_len <= max_len);

  // The planner cuts at the limit kept beside DMA_AXI_CFG
  a_limit_value :
  assert property (disable iff (!rst_n) beat_limit == beats_t'(max_len) + 1'b1);

  a_burst_in_ring :
  assert property (disable iff (!rst_n) aw_push |->
      (aw_addr >= seen_base_q[aw_ring]) && (push_end <= ring_end));

  // Record FIFO: reserved space covers the words held, and words come out in
  // the order they went in, skips included
  word_t words_q[FIFO_DEPTH];
  int unsigned written_q;
  int unsigned freed_q;
  int unsigned freeing;
  logic check_q;
  word_t expected_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= 0;
      freed_q   <= 0;
      check_q   <= 1'b0;
    end else begin
      if (word_valid) begin
        words_q[written_q%FIFO_DEPTH] <= word_data;
        written_q <= written_q + 1;
      end
      freed_q <= freed_q + freeing;
      check_q <= read_issue;
      expected_q <= words_q[freed_q%FIFO_DEPTH];
    end
  end

  assign freeing = skip ? 32'(skip_words) : 32'(read_issue);

  a_fifo_level :
  assert property (disable iff (!rst_n) fifo_level <= FIFO_LEVEL_W'(FIFO_DEPTH));

  a_fifo_no_overwrite :
  assert property (disable iff (!rst_n) written_q - freed_q <= FIFO_DEPTH);

  a_fifo_reserved :
  assert property (disable iff (!rst_n) 32'(fifo_level) >= written_q - freed_q);

  a_fifo_no_underrun :
  assert property (disable iff (!rst_n) (read_issue || skip) |-> freed_q + freeing <= written_q);

  a_fifo_data :
  assert property (disable iff (!rst_n) check_q |-> read_data == expected_q);

  // Peak level: within the depth and never below the level, falling only at a
  // host write, which restarts it from the level
  a_fifo_peak_bound :
  assert property (disable iff (!rst_n)
      (fifo_peak <= FIFO_LEVEL_W'(FIFO_DEPTH)) && (fifo_peak >= fifo_level));

  a_fifo_peak_hold :
  assert property (disable iff (!rst_n) rst_n && !peak_clear |=> fifo_peak >= $past(fifo_peak));

  a_fifo_peak_clear :
  assert property (disable iff (!rst_n) rst_n && peak_clear |=> fifo_peak == fifo_level);

  c_fifo_half :
  cover property (disable iff (!rst_n) fifo_level >= FIFO_LEVEL_W'(FIFO_DEPTH / 2));

  c_w_ahead :
  cover property (disable iff (!rst_n) w_take && !w_len_known);

  c_split_4k :
  cover property (disable iff (!rst_n) aw_push &&
      ((10'(aw_addr[BOUNDARY_LOG2-1:WORD_BYTES_LOG2]) + 10'(aw_len) + 10'd1) == 10'(BOUNDARY_WORDS)));

endmodule
