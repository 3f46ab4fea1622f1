// Assertions on lnt_acq: queue and result bounds, the sequencer handshake, one
// outcome per request, the chip port, and the timing the replay pipeline
// relies on (replica words ahead of use, drain spacing, pass order)
module lnt_acq_chk
  import lnt_pkg::*;
  import lnt_acq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queue and results
    input logic                    push,
    input logic [NUM_CHANNELS-1:0] pending,
    input logic [NUM_CHANNELS-1:0] cancel,
    input logic [NUM_CHANNELS-1:0] take,
    input logic [ QUEUE_DEPTH-1:0] queue_valid,
    input logic [     COUNT_W-1:0] host_total,
    input logic [     COUNT_W-1:0] result_count,
    input logic                    pop_request,
    input logic                    head_host,
    input logic [      CHAN_W-1:0] head_channel,
    input logic                    busy,
    input logic                    host_result_valid,
    input logic                    seq_result_valid,
    input logic [      CHAN_W-1:0] seq_result_channel,

    // Chip port
    input logic                    chip_req_valid,
    input logic                    chip_req_ready,
    input logic [CODE_ENTRY_W-1:0] chip_req_entry,
    input logic [            16:0] chip_req_chip,
    input logic                    copy_busy,
    input logic                    chip_rsp_valid,

    // Replay pipeline
    input logic                 snap_wr_valid,
    input logic                 snap_rd_enable,
    input logic                 pass_start,
    input logic                 replay_busy,
    input logic                 preload_start,
    input logic                 preload_busy,
    input logic                 load_live,
    input logic                 shift_live,
    input logic                 live_cur_valid,
    input logic                 live_word_change,
    input logic                 live_next_valid,
    input logic                 bank_load,
    input logic                 draining,
    input logic                 cand_valid,
    input logic [NUM_PEAKS-1:0] peak_valid
);

  default clocking cb @(posedge clk);
  endclocking

  // Contiguous valid bits of a list kept in order
  function automatic logic packed_low(logic [QUEUE_DEPTH-1:0] valid);
    return (valid & (valid + 1'b1)) == '0;
  endfunction

  // Queue and results
  a_queue_packed :
  assert property (disable iff (!rst_n) packed_low(queue_valid));

  a_peaks_packed :
  assert property (disable iff (!rst_n) packed_low(peak_valid));

  a_host_limit :
  assert property (disable iff (!rst_n) host_total <= COUNT_W'(HOST_LIMIT));

  a_results_bound :
  assert property (disable iff (!rst_n) result_count <= COUNT_W'(RESULT_DEPTH));

  a_result_room :
  assert property (disable iff (!rst_n)
      host_result_valid |-> result_count < COUNT_W'(RESULT_DEPTH));

  // Sequencer takes, one per cycle, never beside a push, never cancelled
  a_take_one :
  assert property (disable iff (!rst_n) $onehot0(take));

  a_take_pending :
  assert property (disable iff (!rst_n) (take & ~(pending & ~cancel)) == '0);

  a_take_or_push :
  assert property (disable iff (!rst_n) !(push && (take != '0)));

  a_take_room :
  assert property (disable iff (!rst_n) (take != '0) |-> !queue_valid[QUEUE_DEPTH-1]);

  // One outcome per request. A request leaves the queue only when the engine is
  // free, and ends with one host result, one sequencer result or, after a
  // cancel, with the engine going idle without one.
  logic outstanding_q;
  logic outstanding_host_q;
  logic cancelled_q;
  logic [CHAN_W-1:0] outstanding_channel_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      cancelled_q   <= 1'b0;
    end else if (pop_request) begin
      outstanding_q         <= 1'b1;
      outstanding_host_q    <= head_host;
      outstanding_channel_q <= head_channel;
      cancelled_q           <= 1'b0;
    end else begin
      if (host_result_valid || seq_result_valid || !busy) begin
        outstanding_q <= 1'b0;
      end
      if (outstanding_q && !outstanding_host_q && cancel[outstanding_channel_q]) begin
        cancelled_q <= 1'b1;
      end
    end
  end

  a_pop_free :
  assert property (disable iff (!rst_n) pop_request |-> !busy);

  a_end_without_result :
  assert property (disable iff (!rst_n) outstanding_q && !busy |-> cancelled_q);

  a_host_result_owner :
  assert property (disable iff (!rst_n) host_result_valid |-> outstanding_q && outstanding_host_q);

  a_seq_result_owner :
  assert property (disable iff (!rst_n) seq_result_valid |->
      outstanding_q && !outstanding_host_q && (seq_result_channel == outstanding_channel_q));

  a_one_outcome :
  assert property (disable iff (!rst_n) !(host_result_valid && seq_result_valid));

  a_busy_outstanding :
  assert property (disable iff (!rst_n) busy |-> outstanding_q);

  // Chip port
  a_chip_hold :
  assert property (disable iff (!rst_n) rst_n && (chip_req_valid && !chip_req_ready) |=>
      chip_req_valid && $stable(
      {chip_req_entry, chip_req_chip}
  ));

  a_chip_copy_only :
  assert property (disable iff (!rst_n) (chip_req_valid || chip_rsp_valid) |-> copy_busy);

  // Snapshot SRAM port
  a_snapshot_port :
  assert property (disable iff (!rst_n) !(snap_wr_valid && snap_rd_enable));

  // Passes start with their taps preloaded, and the next preload waits for the
  // feeds to swap roles
  a_pass_ready :
  assert property (disable iff (!rst_n) pass_start |-> !preload_busy && !replay_busy);

  a_preload_apart :
  assert property (disable iff (!rst_n) preload_start |-> !load_live && !preload_busy);

  // The live feed holds its word before each shift and the following word
  // before it crosses into it
  a_live_word :
  assert property (disable iff (!rst_n) shift_live |-> live_cur_valid);

  a_live_next_word :
  assert property (disable iff (!rst_n) shift_live && live_word_change |-> live_next_valid);

  // The dump bank is drained before the next block ends
  a_bank_drained :
  assert property (disable iff (!rst_n) bank_load |-> !draining);

  // Each candidate sees the peak list its predecessor left
  a_candidate_spacing :
  assert property (disable iff (!rst_n) rst_n && (cand_valid) |=> !cand_valid [* (DRAIN_INTERVAL - 1)]);

endmodule
