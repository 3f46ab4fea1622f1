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
    input axi_cfg_t                  axi_cfg,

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
  ring_ptr_t used_q;
  logic in_range_q;
  ring_ptr_t ptr_q;
  ring_ptr_t to_end_q;
  addr_t addr_q;

  // Room check
  logic [RING_PTR_W:0] used_diff;
  ring_ptr_t used;
  logic [RING_PTR_W:0] to_end_diff;
  logic [RING_PTR_W:0] need;
  logic keep;
  logic drop_go;

  // Burst cut
  beats_t limit_beats;
  logic [BOUNDARY_W-1:0] to_boundary;
  beats_t end_beats;
  beats_t boundary_beats;
  beats_t beats;
  logic wrap;
  logic last;
  logic burst_go;

  // Stage LOAD: ring position and room, with the RPTR held in this cycle
  assign used_diff = {1'b0, alloc_ptr[ring_q]} - {1'b0, ring_rptr[ring_q]};
  assign used = used_diff[RING_PTR_W] ? used_diff[RING_PTR_W-1:0] + ring_size[ring_q] :
      used_diff[RING_PTR_W-1:0];
  assign to_end_diff = {1'b0, ring_size[ring_q]} - {1'b0, alloc_ptr[ring_q]};

  // Stage DECIDE. A ring whose allocation pointer lies outside a SIZE written
  // since it was last enabled cannot place the record, so it is dropped.
  assign need = {1'b0, used_q} + (RING_PTR_W + 1)'(words_q);
  assign keep = in_range_q && (need < {1'b0, size_q}) && !ring_stopped[ring_q];
  assign drop_go = (state_q == PLAN_DECIDE) && !keep && !w_full;

  // Stage BURST
  assign limit_beats = beats_t'(axi_cfg.max_len) + 1'b1;
  assign to_boundary = BOUNDARY_W'(BOUNDARY_WORDS) -
      BOUNDARY_W'(addr_q[BOUNDARY_LOG2-1:WORD_BYTES_LOG2]);
  assign end_beats = (to_end_q > RING_PTR_W'(MAX_BEATS)) ? beats_t'(MAX_BEATS) : beats_t'(to_end_q);
  assign boundary_beats = (to_boundary > BOUNDARY_W'(MAX_BEATS)) ? beats_t'(MAX_BEATS) :
      beats_t'(to_boundary);

  always_comb begin
    beats = beats_t'(remaining_q);
    if (limit_beats < beats) begin
      beats = limit_beats;
    end
    if (end_beats < beats) begin
      beats = end_beats;
    end
    if (boundary_beats < beats) begin
      beats = boundary_beats;
    end
  end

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
      used_q <= used;
      in_range_q <= !to_end_diff[RING_PTR_W] && (to_end_diff != '0);
      ptr_q <= alloc_ptr[ring_q];
      to_end_q <= to_end_diff[RING_PTR_W-1:0];
      addr_q <= ring_base[ring_q] + ADDR_W'({alloc_ptr[ring_q], WORD_BYTES_LOG2'(0)});
    end else if (burst_go) begin
      if (wrap) begin
        ptr_q <= '0;
        to_end_q <= size_q;
        addr_q <= base_q;
      end else begin
        ptr_q <= ptr_q + RING_PTR_W'(beats);
        to_end_q <= to_end_q - RING_PTR_W'(beats);
        addr_q <= addr_q + ADDR_W'({beats, WORD_BYTES_LOG2'(0)});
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
  assign burst_end_ptr = wrap ? '0 : ptr_q + RING_PTR_W'(beats);

  assign aw_push = burst_go;
  assign aw_cmd = aw_cmd_t'{
          ring: ring_q,
          addr: addr_q,
          len: AXI_LEN_FIELD_W'(beats - 1'b1),
          cache: axi_cfg.cache,
          prot: axi_cfg.prot
      };

  assign w_push = burst_go || drop_go;
  assign w_cmd = w_cmd_t'{skip: drop_go, count: drop_go ? beats_t'(words_q) : beats};

endmodule
