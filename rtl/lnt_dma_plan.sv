// Burst planner. It takes the record at the head of the record FIFO, checks
// that its ring has room for the whole record and either drops it or cuts it
// into bursts that end at the burst length limit, at 4 KB boundaries and at
// the ring end. A burst is queued for the address channel, the write-data
// channel and its ring's response tracker in one cycle, so the three stay in
// the same order. Records are planned one after the other, since the room
// check of a record needs the ring position left by the previous one.
module lnt_dma_plan
  import lnt_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Head of the record type queue
    input  logic      type_valid,
    input  rec_type_e type_head,
    output logic      type_pop,

    // Ring settings and state
    input addr_t     [NUM_RINGS-1:0] ring_base,
    input ring_ptr_t [NUM_RINGS-1:0] ring_size,
    input ring_ptr_t [NUM_RINGS-1:0] ring_rptr,
    input ring_ptr_t [NUM_RINGS-1:0] alloc_ptr,
    input logic      [NUM_RINGS-1:0] ring_stopped,
    input logic      [NUM_RINGS-1:0] track_full,
    input beats_t                    burst_limit,
    input logic      [  CACHE_W-1:0] axi_cache,
    input logic      [   PROT_W-1:0] axi_prot,

    // Ring bookkeeping
    output logic      [NUM_RINGS-1:0] sample,
    output logic      [NUM_RINGS-1:0] drop,
    output logic      [NUM_RINGS-1:0] burst_push,
    output logic                      burst_end,
    output ring_ptr_t                 burst_end_ptr,

    // Channel commands
    input  logic    aw_full,
    output logic    aw_push,
    output aw_cmd_t aw_cmd,
    input  logic    w_full,
    output logic    w_push,
    output w_cmd_t  w_cmd
);

  localparam int unsigned BOUNDARY_W = BOUNDARY_LOG2 - WORD_BYTES_LOG2 + 1;
  localparam int unsigned PAGE_W = ADDR_W - BOUNDARY_LOG2;
  localparam int unsigned START_W = RING_PTR_W + WORD_BYTES_LOG2;
  localparam int unsigned START_HIGH_W = ADDR_W - START_W;

  if ((MAX_BEATS != (1 << (BEATS_W - 1))) || (BOUNDARY_WORDS < MAX_BEATS)) begin : g_beats_check
    $error("lnt_dma_plan needs MAX_BEATS to be the top bit of beats_t");
  end

  typedef logic signed [RING_PTR_W+1:0] ring_diff_t;

  typedef enum logic [1:0] {
    PLAN_IDLE   = 2'd0,
    PLAN_LOAD   = 2'd1,
    PLAN_DECIDE = 2'd2,
    PLAN_BURST  = 2'd3
  } plan_state_e;

  plan_state_e state_q;
  ring_t ring_q;
  rec_len_t words_q;
  rec_len_t remaining_q;
  addr_t base_q;
  ring_ptr_t size_q;
  ring_diff_t used_diff_q;
  logic in_range_q;
  ring_ptr_t ptr_q;
  ring_ptr_t to_end_q;
  addr_t addr_q;

  // Room check
  ring_diff_t [NUM_RINGS-1:0] ring_used_diff;
  ring_diff_t used_diff;
  logic [RING_PTR_W:0] to_end_diff;
  ring_diff_t need;
  ring_diff_t size_limit;
  logic room;
  logic keep;
  logic drop_go;

  // Start address
  addr_t [NUM_RINGS-1:0] ring_start_addr;
  addr_t start_addr;

  // Burst cut
  logic [BOUNDARY_W-2:0] page_offset;
  logic near_boundary;
  beats_t remaining_beats;
  beats_t end_beats;
  beats_t boundary_beats;
  beats_t length_beats;
  beats_t room_beats;
  beats_t beats;
  logic wrap;
  logic last;
  logic burst_go;
  logic [BOUNDARY_W-1:0] offset_sum;
  logic [PAGE_W-1:0] page_next;
  addr_t burst_addr;
  logic [BEATS_W:0] ptr_low;
  logic [RING_PTR_W-BEATS_W-1:0] ptr_high_next;
  ring_ptr_t ptr_next;
  logic [BEATS_W:0] to_end_low;
  logic [RING_PTR_W-BEATS_W-1:0] to_end_high_less;
  ring_ptr_t to_end_left;

  // Stage LOAD: ring position and room, with the RPTR held in this cycle. Both
  // rings are worked out and the planned ring picks its results, so the
  // ring select is not in front of the carry chains.
  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    logic [START_W:0] start_low;
    logic [START_HIGH_W-1:0] base_high;
    logic [START_HIGH_W-1:0] base_high_next;

    assign ring_used_diff[r] = $signed({2'b00, alloc_ptr[r]}) - $signed({2'b00, ring_rptr[r]});

    // BASE + 8 alloc, with the carry into the bits above the offset selecting
    // a precomputed increment, so no carry runs the full 40 bits
    assign start_low = {1'b0, ring_base[r][START_W-1:0]} + {1'b0, alloc_ptr[r], WORD_BYTES_LOG2'(0)};
    assign base_high = ring_base[r][ADDR_W-1:START_W];
    assign base_high_next = base_high + 1'b1;
    assign ring_start_addr[r] = {
      start_low[START_W] ? base_high_next : base_high, start_low[START_W-1:0]
    };
  end

  assign used_diff = ring_used_diff[ring_q];
  assign to_end_diff = {1'b0, ring_size[ring_q]} - {1'b0, alloc_ptr[ring_q]};
  assign start_addr = ring_start_addr[ring_q];

  // Stage DECIDE. A ring whose allocation pointer lies outside a SIZE written
  // since it was last enabled cannot place the record, so it is dropped.
  // The words in use are alloc - RPTR, plus SIZE when that borrows. We leave
  // SIZE out of the sum, so on a borrow the record fits when the sum stays
  // negative.
  assign need = used_diff_q + $signed((RING_PTR_W + 2)'(words_q));
  assign size_limit = $signed({2'b00, size_q});
  assign room = used_diff_q[RING_PTR_W+1] ? (need < ring_diff_t'(0)) : (need < size_limit);
  assign keep = in_range_q && room && !ring_stopped[ring_q];
  assign drop_go = (state_q == PLAN_DECIDE) && !keep && !w_full;

  // Stage BURST
  // The 4 KB boundary limits a burst only in the last MAX_BEATS words of a
  // page, where the low bits of the page offset give the distance, so no
  // subtract over the whole offset is needed.
  assign page_offset = addr_q[BOUNDARY_LOG2-1:WORD_BYTES_LOG2];
  assign near_boundary = &page_offset[BOUNDARY_W-2:BEATS_W-1];
  assign boundary_beats = near_boundary ?
      beats_t'(MAX_BEATS) - beats_t'(page_offset[BEATS_W-2:0]) : beats_t'(MAX_BEATS);
  assign end_beats = (to_end_q > RING_PTR_W'(MAX_BEATS)) ? beats_t'(MAX_BEATS) : beats_t'(to_end_q);
  assign remaining_beats = beats_t'(remaining_q);

  // The shortest of the four lengths, taken in pairs
  always_comb begin
    length_beats = remaining_beats;
    if (burst_limit < remaining_beats) begin
      length_beats = burst_limit;
    end
    room_beats = end_beats;
    if (boundary_beats < end_beats) begin
      room_beats = boundary_beats;
    end
    beats = length_beats;
    if (room_beats < length_beats) begin
      beats = room_beats;
    end
  end

  // Next burst address. A burst never crosses a 4 KB boundary, so the sum of
  // the page offset and the beats carries only when the burst ends on one, and
  // the page number then takes its precomputed increment.
  assign offset_sum = {1'b0, addr_q[BOUNDARY_LOG2-1:WORD_BYTES_LOG2]} + BOUNDARY_W'(beats);
  assign page_next = addr_q[ADDR_W-1:BOUNDARY_LOG2] + 1'b1;
  assign burst_addr = {
    offset_sum[BOUNDARY_W-1] ? page_next : addr_q[ADDR_W-1:BOUNDARY_LOG2],
    offset_sum[BOUNDARY_W-2:0],
    addr_q[WORD_BYTES_LOG2-1:0]
  };

  // Words to the ring end after the burst, split the same way, with a borrow
  // out of the low bits selecting the precomputed decrement of the others
  assign to_end_low = {1'b0, to_end_q[BEATS_W-1:0]} - {1'b0, beats};
  assign to_end_high_less = to_end_q[RING_PTR_W-1:BEATS_W] - 1'b1;
  assign to_end_left = {
    to_end_low[BEATS_W] ? to_end_high_less : to_end_q[RING_PTR_W-1:BEATS_W], to_end_low[BEATS_W-1:0]
  };

  // Offset after the burst, split the same way
  assign ptr_low = {1'b0, ptr_q[BEATS_W-1:0]} + {1'b0, beats};
  assign ptr_high_next = ptr_q[RING_PTR_W-1:BEATS_W] + 1'b1;
  assign ptr_next = {
    ptr_low[BEATS_W] ? ptr_high_next : ptr_q[RING_PTR_W-1:BEATS_W], ptr_low[BEATS_W-1:0]
  };

  assign wrap = to_end_q == RING_PTR_W'(beats);
  assign last = beats_t'(remaining_q) == beats;
  assign burst_go = (state_q == PLAN_BURST) && !aw_full && !w_full && !track_full[ring_q];

  // Sequencing
  assign type_pop = (state_q == PLAN_IDLE) && type_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= PLAN_IDLE;
      ring_q <= '0;
      words_q <= '0;
      remaining_q <= '0;
    end else begin
      case (state_q)
        PLAN_IDLE: begin
          if (type_valid) begin
            ring_q  <= rec_ring(type_head);
            words_q <= rec_words(type_head);
            state_q <= PLAN_LOAD;
          end
        end
        PLAN_LOAD: begin
          state_q <= PLAN_DECIDE;
        end
        PLAN_DECIDE: begin
          if (keep) begin
            remaining_q <= words_q;
            state_q <= PLAN_BURST;
          end else if (drop_go) begin
            state_q <= PLAN_IDLE;
          end
        end
        default: begin
          if (burst_go) begin
            remaining_q <= remaining_q - rec_len_t'(beats);
            if (last) begin
              state_q <= PLAN_IDLE;
            end
          end
        end
      endcase
    end
  end

  // Record position, loaded in LOAD and walked in BURST
  always_ff @(posedge clk) begin
    if (state_q == PLAN_LOAD) begin
      base_q <= ring_base[ring_q];
      size_q <= ring_size[ring_q];
      used_diff_q <= used_diff;
      in_range_q <= !to_end_diff[RING_PTR_W] && (to_end_diff != '0);
      ptr_q <= alloc_ptr[ring_q];
      to_end_q <= to_end_diff[RING_PTR_W-1:0];
      addr_q <= start_addr;
    end else if (burst_go) begin
      if (wrap) begin
        ptr_q <= '0;
        to_end_q <= size_q;
        addr_q <= base_q;
      end else begin
        ptr_q <= ptr_next;
        to_end_q <= to_end_left;
        addr_q <= burst_addr;
      end
    end
  end

  // Outputs
  always_comb begin
    sample = '0;
    drop = '0;
    burst_push = '0;
    sample[ring_q] = state_q == PLAN_LOAD;
    drop[ring_q] = drop_go;
    burst_push[ring_q] = burst_go;
  end

  assign burst_end = last;
  assign burst_end_ptr = wrap ? '0 : ptr_next;

  assign aw_push = burst_go;
  assign aw_cmd = aw_cmd_t'{
          ring: ring_q,
          addr: addr_q,
          len: AXI_LEN_FIELD_W'(beats - 1'b1),
          cache: axi_cache,
          prot: axi_prot
      };

  assign w_push = burst_go || drop_go;
  assign w_cmd = w_cmd_t'{skip: drop_go, count: drop_go ? beats_t'(words_q) : beats};

endmodule
