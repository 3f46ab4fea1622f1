// Replica source of the search. The code of a request is copied through the
// chip port into a private code RAM when the search begins, so later code or
// table writes cannot reach it. Two feeds walk the copy: the live feed shifts
// the 512-tap live register as the replay advances, and the other preloads
// the next pass's 512 taps while the current pass runs. The feeds swap roles
// when a pass starts.
module lnt_acq_replica
  import lnt_pkg::*;
  import lnt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lnt_chip_req_if.source chips,

    // Code copy
    input  logic                    copy_start,
    input  logic [CODE_ENTRY_W-1:0] copy_entry,
    input  logic                    boc,
    output logic                    copy_busy,

    // Preload of the next pass, the taps of hypotheses pos to pos + 511
    input  logic             preload_start,
    input  logic [HYP_W-1:0] preload_pos,
    output logic             preload_busy,

    // Replay
    input  logic                 load_live,
    input  logic                 shift_live,
    output logic [NUM_LANES-1:0] live
);

  localparam int unsigned NUM_FEEDS = 2;
  localparam int unsigned COPY_COUNT_W = CODE_RAM_ADDR_W + 1;

  // Code copy
  logic copying_q;
  logic [COPY_COUNT_W-1:0] copy_words;
  logic [COPY_COUNT_W-1:0] issued_q;
  logic [COPY_COUNT_W-1:0] received_q;
  logic [CODE_ENTRY_W-1:0] entry_q;

  assign copy_words = boc ? COPY_COUNT_W'(CODE_WORDS_B1C) : COPY_COUNT_W'(CODE_WORDS_B1I);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copying_q  <= 1'b0;
      issued_q   <= '0;
      received_q <= '0;
      entry_q    <= '0;
    end else if (copy_start) begin
      copying_q  <= 1'b1;
      issued_q   <= '0;
      received_q <= '0;
      entry_q    <= copy_entry;
    end else begin
      if (chips.req_valid && chips.req_ready) begin
        issued_q <= issued_q + 1'b1;
      end
      if (chips.rsp_valid) begin
        received_q <= received_q + 1'b1;
        if (received_q == copy_words - 1'b1) begin
          copying_q <= 1'b0;
        end
      end
    end
  end

  assign chips.req_valid = copying_q && (issued_q != copy_words);
  assign chips.req_entry = entry_q;
  assign chips.req_chip = 17'(issued_q) << CHIP_BIT_W;
  assign copy_busy = copying_q;

  // Code RAM
  logic [NUM_FEEDS-1:0] rd_req;
  logic [NUM_FEEDS-1:0][CODE_RAM_ADDR_W-1:0] rd_addr;
  logic [NUM_FEEDS-1:0] rd_grant;
  logic [NUM_FEEDS-1:0] rd_valid_q;
  logic [CODE_WORD_W-1:0] rd_data;

  assign rd_grant[0] = rd_req[0];
  assign rd_grant[1] = rd_req[1] && !rd_req[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_q <= '0;
    end else begin
      rd_valid_q <= rd_grant;
    end
  end

  lnt_ram_1r1w #(
      .DEPTH(CODE_RAM_WORDS),
      .WIDTH(CODE_WORD_W)
  ) u_code_ram (
      .wr_clk   (clk),
      .wr_enable(chips.rsp_valid && copying_q),
      .wr_addr  (received_q[CODE_RAM_ADDR_W-1:0]),
      .wr_data  (chips.rsp_chips),
      .rd_clk   (clk),
      .rd_enable(|rd_grant),
      .rd_addr  (rd_grant[0] ? rd_addr[0] : rd_addr[1]),
      .rd_data  (rd_data)
  );

  // Feeds
  logic live_sel_q;
  logic [NUM_FEEDS-1:0] feed_seek;
  logic [NUM_FEEDS-1:0] feed_advance;
  logic [NUM_FEEDS-1:0] feed_ready;
  logic [NUM_FEEDS-1:0] feed_value;

  for (genvar f = 0; f < NUM_FEEDS; f++) begin : g_feed
    lnt_acq_feed u_feed (
        .clk     (clk),
        .rst_n   (rst_n),
        .boc     (boc),
        .seek    (feed_seek[f]),
        .seek_pos(preload_pos),
        .advance (feed_advance[f]),
        .ready   (feed_ready[f]),
        .value   (feed_value[f]),
        .rd_req  (rd_req[f]),
        .rd_addr (rd_addr[f]),
        .rd_grant(rd_grant[f]),
        .rd_valid(rd_valid_q[f]),
        .rd_data (rd_data)
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_sel_q <= 1'b0;
    end else if (load_live) begin
      live_sel_q <= !live_sel_q;
    end
  end

  // Preload
  logic preloading_q;
  logic [LANE_W:0] preload_count_q;
  logic preload_shift;
  logic [NUM_LANES-1:0] next_q;

  assign preload_shift = preloading_q && feed_ready[!live_sel_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preloading_q    <= 1'b0;
      preload_count_q <= '0;
    end else if (preload_start) begin
      preloading_q    <= 1'b1;
      preload_count_q <= '0;
    end else if (preload_shift) begin
      preload_count_q <= preload_count_q + 1'b1;
      if (preload_count_q == (LANE_W + 1)'(NUM_LANES - 1)) begin
        preloading_q <= 1'b0;
      end
    end
  end

  assign preload_busy = preloading_q;

  always_comb begin
    feed_seek = '0;
    feed_advance = '0;
    feed_seek[!live_sel_q] = preload_start;
    feed_advance[!live_sel_q] = preload_shift;
    feed_advance[live_sel_q] = shift_live;
  end

  // Tap registers, hypothesis s + j in tap j
  always_ff @(posedge clk) begin
    if (preload_shift) begin
      next_q <= {feed_value[!live_sel_q], next_q[NUM_LANES-1:1]};
    end
  end

  always_ff @(posedge clk) begin
    if (load_live) begin
      live <= next_q;
    end else if (shift_live) begin
      live <= {feed_value[live_sel_q], live[NUM_LANES-1:1]};
    end
  end

endmodule
