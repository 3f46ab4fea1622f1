// Write-pointer side of one ring. Every burst of the ring is tracked from
// planning to its response, and WPTR moves to the end of a record when the
// burst carrying its last word returns OKAY. Responses of one AXI ID come back
// in order, so the tracker is a plain queue. A write error or a re-enable makes
// every burst still tracked stale, and stale responses never move WPTR.
module lnt_dma_ring
  import lnt_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Registers
    input ring_ptr_t size,
    input ring_ptr_t rptr,
    input ring_ptr_t thresh,
    input logic      enable_rise,
    input logic      err_clear,
    input logic      full_clear,

    // Planner
    input  logic      sample,
    input  logic      drop,
    input  logic      burst_push,
    input  logic      burst_end,
    input  ring_ptr_t burst_end_ptr,
    output ring_ptr_t alloc_ptr,
    output logic      track_full,

    // Write responses of this ring's ID
    input logic resp_valid,
    input logic resp_okay,

    // Status and events
    output ring_ptr_t wptr,
    output logic      err,
    output logic      full,
    output logic      busy,
    output logic      resp_error,
    output logic      threshold
);

  localparam int unsigned TRACK_LEVEL_W = $clog2(OUTSTANDING + 1);

  typedef struct packed {
    logic stale;
    logic record_end;
    ring_ptr_t end_ptr;
  } track_t;

  ring_ptr_t wptr_q;
  ring_ptr_t alloc_ptr_q;
  logic err_q;
  logic full_q;
  logic record_stale_q;
  logic [TRACK_LEVEL_W-1:0] stale_count_q;
  logic advance_q;
  logic resp_error_q;
  logic threshold_q;

  logic err_set;
  logic resume;
  logic restart;
  logic mark_stale;
  track_t push_entry;
  logic track_valid;
  track_t track_head;
  logic track_pop;
  logic [TRACK_LEVEL_W-1:0] track_level;
  logic [TRACK_LEVEL_W-1:0] track_level_next;
  logic head_stale;
  logic advance;

  logic signed [RING_PTR_W+1:0] used_diff;
  logic signed [RING_PTR_W+1:0] plain_thresh;
  logic signed [RING_PTR_W+1:0] wrap_thresh;
  logic reached;

  // Restarts. Clearing ERR resumes at WPTR and setting EN starts over at 0.
  assign track_pop = resp_valid && track_valid;
  assign err_set = track_pop && !resp_okay;
  assign resume = err_q && err_clear && !err_set;
  assign restart = enable_rise || resume;
  assign mark_stale = err_set || enable_rise;

  // Burst tracking
  assign push_entry = track_t'{
          stale: err_q || err_set || restart || record_stale_q,
          record_end: burst_end,
          end_ptr: burst_end_ptr
      };

  lnt_dma_queue #(
      .WIDTH($bits(track_t)),
      .DEPTH(OUTSTANDING)
  ) u_track (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (burst_push),
      .push_data (push_entry),
      .full      (track_full),
      .head_valid(track_valid),
      .head      (track_head),
      .pop       (track_pop),
      .level     (track_level)
  );

  assign track_level_next = track_level + TRACK_LEVEL_W'(burst_push) - TRACK_LEVEL_W'(track_pop);
  assign head_stale = track_head.stale || (stale_count_q != '0);
  assign advance = track_pop && resp_okay && !head_stale && track_head.record_end && !enable_rise;

  // The count covers the entries queued when a bulk marking happens, since
  // they cannot be rewritten in place
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_count_q <= '0;
    end else if (mark_stale) begin
      stale_count_q <= track_level_next;
    end else if (track_pop && (stale_count_q != '0)) begin
      stale_count_q <= stale_count_q - 1'b1;
    end
  end

  // A record planned across a restart keeps its bursts stale and does not
  // move the allocation pointer. The next room check clears the mark.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_stale_q <= 1'b0;
    end else if (restart) begin
      record_stale_q <= 1'b1;
    end else if (sample) begin
      record_stale_q <= 1'b0;
    end
  end

  // Pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wptr_q <= '0;
      alloc_ptr_q <= '0;
      advance_q <= 1'b0;
    end else begin
      if (enable_rise) begin
        wptr_q <= '0;
      end else if (advance) begin
        wptr_q <= track_head.end_ptr;
      end
      advance_q <= advance;

      if (enable_rise) begin
        alloc_ptr_q <= '0;
      end else if (resume) begin
        alloc_ptr_q <= wptr_q;
      end else if (burst_push && burst_end && !record_stale_q) begin
        alloc_ptr_q <= burst_end_ptr;
      end
    end
  end

  // Status bits, a set wins over a clear in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_q  <= 1'b0;
      full_q <= 1'b0;
    end else begin
      if (err_set) begin
        err_q <= 1'b1;
      end else if (err_clear || enable_rise) begin
        err_q <= 1'b0;
      end
      if (drop) begin
        full_q <= 1'b1;
      end else if (full_clear || enable_rise) begin
        full_q <= 1'b0;
      end
    end
  end

  // Threshold, checked in the cycle after each advance. Adding SIZE on a wrap
  // would put a third carry chain in series, so we compare the raw difference
  // with THRESH and with THRESH - SIZE in parallel and let the borrow pick.
  assign used_diff = $signed({2'b00, wptr_q}) - $signed({2'b00, rptr});
  assign plain_thresh = $signed({2'b00, thresh});
  assign wrap_thresh = plain_thresh - $signed({2'b00, size});
  assign reached = used_diff[RING_PTR_W+1] ? (used_diff >= wrap_thresh) : (used_diff >= plain_thresh);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_error_q <= 1'b0;
      threshold_q  <= 1'b0;
    end else begin
      resp_error_q <= err_set;
      threshold_q  <= advance_q && (thresh != '0) && reached;
    end
  end

  assign alloc_ptr = alloc_ptr_q;
  assign wptr = wptr_q;
  assign err = err_q;
  assign full = full_q;
  assign busy = track_valid;
  assign resp_error = resp_error_q;
  assign threshold = threshold_q;

endmodule
