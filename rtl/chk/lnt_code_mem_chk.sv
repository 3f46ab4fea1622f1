// Assertions on the ports, the SRAM port priority and the start handshake of lnt_code_mem
module lnt_code_mem_chk
  import lnt_pkg::*;
  import lnt_code_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot stream
    input logic  [NUM_ENGINES-1:0] in_valid,
    input slot_t [NUM_ENGINES-1:0] in_slot,
    input logic  [NUM_ENGINES-1:0] out_valid,
    input slot_t [NUM_ENGINES-1:0] out_slot,

    input logic [EVENT_INC_W-1:0] chip_underrun,

    // Start handshake
    input logic              start_valid,
    input logic [CHAN_W-1:0] start_channel,
    input logic [ GEN_W-1:0] start_gen,
    input logic              code_ack,

    // Code SRAM port
    input logic                    fill_read_valid,
    input logic                    acq_valid,
    input logic                    acq_ready,
    input logic [CODE_ENTRY_W-1:0] acq_entry,
    input logic [            16:0] acq_chip,
    input logic                    acq_rsp_valid,
    input logic                    host_code_valid,
    input logic                    host_code_grant,

    // Secondary SRAM port
    input logic                    dump_valid,
    input logic                    dump_ready,
    input logic [CODE_ENTRY_W-1:0] dump_entry,
    input logic [            16:0] dump_chip,
    input logic                    dump_rsp_valid,
    input logic                    host_sec_valid,
    input logic                    host_sec_grant
);

  logic acq_take;
  logic dump_take;
  logic [HOST_WAIT_W-1:0] host_code_lost_q;
  logic [HOST_WAIT_W-1:0] host_sec_lost_q;
  logic host_code_due;
  logic [HOST_WAIT_W+1:0] host_code_wait_q;
  logic host_sec_due;
  logic acked_q;
  logic [CHAN_W-1:0] acked_channel_q;
  logic [GEN_W-1:0] acked_gen_q;
  logic [NUM_ENGINES-1:0] out_underrun;
  logic [EVENT_INC_W-1:0] out_underrun_count;
  slot_t [NUM_ENGINES-1:0] in_plain;
  slot_t [NUM_ENGINES-1:0] out_plain;

  assign acq_take  = acq_valid && acq_ready;
  assign dump_take = dump_valid && dump_ready;

  // Records without their chips, which must pass through unchanged
  always_comb begin
    out_underrun_count = '0;
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      in_plain[e] = in_slot[e];
      in_plain[e].chips = '0;
      out_plain[e] = out_slot[e];
      out_plain[e].chips = '0;
      out_underrun[e] = out_valid[e] && out_slot[e].chips.underrun;
      out_underrun_count = out_underrun_count + EVENT_INC_W'(out_underrun[e]);
    end
  end

  // Cycles the host code access has waited, in all
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_code_wait_q <= '0;
    end else if (!host_code_valid || host_code_grant) begin
      host_code_wait_q <= '0;
    end else if (host_code_wait_q != '1) begin
      host_code_wait_q <= host_code_wait_q + 1'b1;
    end
  end

  // Cycles of the waiting host code access, and secondary reads that went
  // ahead of the waiting host secondary access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_code_lost_q <= '0;
      host_sec_lost_q  <= '0;
    end else begin
      if (!host_code_valid || host_code_grant) begin
        host_code_lost_q <= '0;
      end else if (!host_code_due) begin
        host_code_lost_q <= host_code_lost_q + 1'b1;
      end
      if (!host_sec_valid || host_sec_grant) begin
        host_sec_lost_q <= '0;
      end else if (dump_take) begin
        host_sec_lost_q <= host_sec_lost_q + 1'b1;
      end
    end
  end

  assign host_code_due = host_code_valid && (host_code_lost_q == HOST_WAIT_W'(HOST_WAIT_LIMIT));
  assign host_sec_due  = host_sec_valid && (host_sec_lost_q == HOST_WAIT_W'(HOST_WAIT_LIMIT));

  // Request acknowledged and not yet withdrawn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acked_q <= 1'b0;
      acked_channel_q <= '0;
      acked_gen_q <= '0;
    end else if (code_ack) begin
      acked_q <= 1'b1;
      acked_channel_q <= start_channel;
      acked_gen_q <= start_gen;
    end else if (!start_valid || (start_channel != acked_channel_q) ||
                 (start_gen != acked_gen_q)) begin
      acked_q <= 1'b0;
    end
  end

  // Checks start one cycle after reset ends, because the sampled values of the
  // release edge still belong to the reset
  logic running_q;

  always_ff @(posedge clk) begin
    running_q <= rst_n;
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !running_q);

  // Slot stream
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    a_latency_in :
    assert property (in_valid[e] |-> ##2 out_valid[e]);

    a_latency_out :
    assert property (out_valid[e] |-> $past(in_valid[e], 2));

    a_record_kept :
    assert property (out_valid[e] |-> out_plain[e] == $past(in_plain[e], 2));

    a_idle_slot_no_chips :
    assert property (out_valid[e] && !out_slot[e].active |-> out_slot[e].chips == '0);

    a_inactive_code_no_chips :
    assert property (out_valid[e] |-> (out_slot[e].chips.b1i_active ||
        (!out_slot[e].chips.b1i_e && !out_slot[e].chips.b1i_p && !out_slot[e].chips.b1i_l)) &&
        (out_slot[e].chips.pilot_active ||
        (!out_slot[e].chips.pilot_e && !out_slot[e].chips.pilot_p && !out_slot[e].chips.pilot_l)) &&
        (out_slot[e].chips.data_active || !out_slot[e].chips.data_p));

    a_out_known :
    assert property (out_valid[e] |-> !$isunknown(out_slot[e].chips));

    c_underrun :
    cover property (out_underrun[e]);
  end

  a_valid_known :
  assert property (!$isunknown(
      {out_valid, chip_underrun, code_ack, acq_rsp_valid, dump_rsp_valid}
  ));

  a_underrun_counted :
  assert property (##1 chip_underrun == $past(out_underrun_count));

  // Code SRAM port: one access per cycle, refills first, then acquisition, then
  // the host, which goes ahead of acquisition once it has waited
  // HOST_WAIT_LIMIT cycles and is granted at most three cycles later
  a_one_access :
  assert property ($onehot0({fill_read_valid, acq_take, host_code_grant}));

  a_refill_first :
  assert property (fill_read_valid |-> !acq_ready && !host_code_grant);

  a_acq_before_host :
  assert property (acq_valid && host_code_grant |-> host_code_due);

  a_host_wait_bounded :
  assert property (host_code_lost_q <= HOST_WAIT_W'(HOST_WAIT_LIMIT));

  a_host_code_granted_in_time :
  assert property (host_code_wait_q <= (HOST_WAIT_W + 2)'(HOST_WAIT_LIMIT + 3));

  a_acq_not_held :
  assert property (!fill_read_valid && !host_code_due |-> acq_ready);

  a_host_not_held :
  assert property (host_code_valid && !fill_read_valid && (!acq_valid || host_code_due) |->
      host_code_grant);

  a_grant_requested :
  assert property (host_code_grant |-> host_code_valid);

  a_acq_response :
  assert property (acq_take |-> ##2 acq_rsp_valid);

  a_acq_response_requested :
  assert property (acq_rsp_valid |-> $past(acq_take, 2));

  a_acq_request_held :
  assert property (rst_n && (acq_valid && !acq_ready) |=> acq_valid && $stable(
      acq_entry
  ) && $stable(
      acq_chip
  ));

  c_acq_waits :
  cover property (acq_valid && !acq_ready);

  c_host_waits :
  cover property (host_code_valid && !host_code_grant);

  c_host_ahead_of_acq :
  cover property (acq_valid && host_code_grant);

  // Secondary SRAM port: the dump unit first, with the same bound for the host
  a_sec_one_access :
  assert property (!(dump_take && host_sec_grant));

  a_sec_dump_first :
  assert property (dump_valid && host_sec_grant |-> host_sec_due);

  a_sec_wait_bounded :
  assert property (host_sec_lost_q <= HOST_WAIT_W'(HOST_WAIT_LIMIT));

  a_sec_dump_not_held :
  assert property (!host_sec_due |-> dump_ready);

  a_sec_host_not_held :
  assert property (host_sec_valid && (!dump_valid || host_sec_due) |-> host_sec_grant);

  a_dump_request_held :
  assert property (rst_n && (dump_valid && !dump_ready) |=> dump_valid && $stable(
      dump_entry
  ) && $stable(
      dump_chip
  ));

  a_sec_response :
  assert property (dump_take |-> ##2 dump_rsp_valid);

  a_sec_response_requested :
  assert property (dump_rsp_valid |-> $past(dump_take, 2));

  // Start handshake: one pulse per request, only while it is held
  a_ack_with_request :
  assert property (code_ack |-> start_valid);

  a_ack_once :
  assert property (code_ack |-> !acked_q);

  c_start_acked :
  cover property (code_ack);

endmodule
