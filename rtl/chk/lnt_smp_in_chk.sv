// Assertions on the ports and the link state of lnt_smp_in
module lnt_smp_in_chk
  import lnt_pkg::*;
(
    input logic clk_smp,
    input logic rst_smp_n,
    input logic clk_core,
    input logic rst_core_n,

    input logic time_mark,

    input logic    out_valid,
    input logic    out_ready,
    input sample_t out_sample,

    input logic      req_valid,
    input logic      req_ready,
    input logic      rsp_valid,
    input logic      rsp_error,
    input reg_data_t rsp_rdata,

    input logic link_ready,
    input logic link_flushing,
    input logic link_lost,
    input logic fifo_pop,

    input logic [EVENT_INC_W-1:0] fifo_overflow_inc,
    input logic [EVENT_INC_W-1:0] sample_gap_inc,
    input logic [EVENT_INC_W-1:0] blanked_inc,
    input logic                   tmark_busy,
    input logic                   tmark_arm
);

  logic delivered;
  logic [INDEX_W-1:0] delivered_count_q;
  logic [INDEX_W-1:0] popped_count_q;
  logic [INDEX_W-1:0] gap_due_q;
  logic gap_armed_q;

  assign delivered = out_valid && out_ready;

  // Sample order. Samples leave in the order they were popped, so the first
  // pop after a link loss is also the delivery that must carry the gap flag.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      delivered_count_q <= '0;
      popped_count_q <= '0;
      gap_due_q <= '0;
      gap_armed_q <= 1'b0;
    end else begin
      if (delivered) begin
        delivered_count_q <= delivered_count_q + 1'b1;
      end
      if (fifo_pop) begin
        popped_count_q <= popped_count_q + 1'b1;
      end
      if (link_lost) begin
        gap_due_q   <= popped_count_q;
        gap_armed_q <= 1'b1;
      end
    end
  end

  // Sample stream
  a_out_hold :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      rst_core_n && (out_valid && !out_ready) |=> out_valid && $stable(
      out_sample
  ));

  a_valid_known :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) !$isunknown(out_valid));

  a_sample_known :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) out_valid |-> !$isunknown(
      out_sample
  ));

  a_blank_is_zero :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      out_valid && out_sample.blank |-> out_sample.i == '0 && out_sample.q == '0);

  a_index_steps :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      delivered |-> out_sample.index == delivered_count_q);

  a_gap_after_loss :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      delivered && gap_armed_q && (delivered_count_q == gap_due_q) |-> out_sample.gap);

  // Register bus
  a_no_ready_in_reset :
  assert property (@(posedge clk_core) !rst_core_n |-> !req_ready);

  a_response_follows :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) rsp_valid == $past(
      req_valid && req_ready
  ));

  a_error_reads_zero :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      rsp_valid && rsp_error |-> rsp_rdata == '0);

  // Link state
  a_link_state :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) link_ready != link_flushing);

  a_pop_while_running :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) fifo_pop |-> link_ready);

  a_loss_while_running :
  assert property (@(posedge clk_core) disable iff (!rst_core_n) link_lost |-> link_ready);

  a_arm_while_running :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      tmark_arm |-> link_ready && !tmark_busy);

  // Events
  a_single_events :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      fifo_overflow_inc <= 1 && blanked_inc <= 1);

  a_overflow_is_gap :
  assert property (@(posedge clk_core) disable iff (!rst_core_n)
      fifo_overflow_inc != 0 |-> sample_gap_inc != 0);

  // Time mark
  a_mark_one_cycle :
  assert property (@(posedge clk_smp) disable iff (!rst_smp_n) rst_smp_n && (time_mark) |=> !time_mark);

  c_loss :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) link_lost);

  c_gap_delivered :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) delivered && out_sample.gap);

  c_epoch_delivered :
  cover property (@(posedge clk_core) disable iff (!rst_core_n) delivered && out_sample.epoch);

endmodule
