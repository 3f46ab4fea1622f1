// Assertions on lnt_dump: handshakes, the dump queue and its fork to the
// discriminator and the dump records, the start handshake, the phase register
// writes, and the fate of every partial sum against an own generation model
module lnt_dump_chk
  import lnt_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 32,
    parameter int unsigned LEVEL_W = 6,
    parameter int unsigned MAX_LATENCY = 64
) (
    input logic clk,
    input logic rst_n,

    // Partial sums
    input logic  [NUM_ENGINES-1:0] psum_valid,
    input logic  [NUM_ENGINES-1:0] psum_ready,
    input psum_t [NUM_ENGINES-1:0] psum,

    // Start handshake
    input logic              start_valid,
    input logic [CHAN_W-1:0] start_channel,
    input logic [ GEN_W-1:0] start_gen,
    input logic              dump_ack,

    // Outputs
    input logic  intg_valid,
    input logic  intg_ready,
    input intg_t intg,
    input logic  rec_valid,
    input logic  rec_ready,
    input intg_t rec,
    input logic  sym_valid,
    input logic  sym_ready,
    input sym_t  sym,

    // Secondary port
    input logic        sec_req_valid,
    input logic        sec_req_ready,
    input logic [ 5:0] sec_req_entry,
    input logic [16:0] sec_req_chip,
    input logic        sec_rsp_valid,

    // Events
    input logic [EVENT_INC_W-1:0] dumpq_overflow,
    input logic [EVENT_INC_W-1:0] stale_drop,

    // Write-back stage and the dump queue inside the unit
    input logic                write_valid,
    input logic                write_init,
    input logic  [ CHAN_W-1:0] write_channel,
    input logic  [  GEN_W-1:0] write_gen,
    input logic  [EPOCH_W-1:0] write_end_epoch,
    input logic                queue_push,
    input intg_t               queue_record,
    input logic                queue_overflow,
    input logic  [LEVEL_W-1:0] queue_level,
    input logic                queue_drop,
    input logic  [ CHAN_W-1:0] queue_drop_channel,

    // Head of the dump queue
    input logic                         load_valid,
    input logic      [      CHAN_W-1:0] load_channel,
    input logic                         head_valid,
    input logic                         head_leave,
    input logic      [      CHAN_W-1:0] head_channel,
    input chan_cfg_t [NUM_CHANNELS-1:0] chan_cfg,

    // Phase registers, the host's writes and the sequencer's
    input logic                                      phase_wr_valid,
    input logic [      CHAN_W-1:0]                   phase_wr_channel,
    input logic                                      phase_wr_nh,
    input logic                                      phase_wr_phase_valid,
    input logic [SEC_OFFSET_W-1:0]                   phase_wr_offset,
    input logic                                      host_sec_write,
    input logic                                      host_nh_write,
    input logic [      CHAN_W-1:0]                   host_channel,
    input logic                                      host_phase_valid,
    input logic [SEC_OFFSET_W-1:0]                   host_sec_offset,
    input logic [ NH_OFFSET_W-1:0]                   host_nh_offset,
    input logic [NUM_CHANNELS-1:0]                   nh_valid,
    input logic [NUM_CHANNELS-1:0][ NH_OFFSET_W-1:0] nh_offset,
    input logic [NUM_CHANNELS-1:0]                   sec_valid,
    input logic [NUM_CHANNELS-1:0][SEC_OFFSET_W-1:0] sec_offset
);

  localparam int unsigned BOARD_DEPTH = 64;
  localparam int unsigned NH_OFFSET_MAX = MAX_EPOCHS - 1;
  localparam int unsigned SEC_OFFSET_MAX = 1799;

  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0] gen;
    logic [EPOCH_W-1:0] end_epoch;
    int unsigned accepted;
  } expect_t;

  logic [NUM_CHANNELS-1:0][GEN_W-1:0] gen_model_q;
  logic [NUM_CHANNELS-1:0] acked_q;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] acked_gen_q;
  logic [NUM_CHANNELS-1:0] intg_old_ok_q;
  logic [NUM_CHANNELS-1:0] sym_old_ok_q;
  logic new_request;
  logic sym_pop;
  int queued_q[NUM_CHANNELS];
  int unsigned cycle_q;
  int outstanding_q;

  expect_t writes[BOARD_DEPTH];
  expect_t records[BOARD_DEPTH];
  int unsigned writes_in_q;
  int unsigned writes_out_q;
  int unsigned records_in_q;
  int unsigned records_out_q;

  logic accept;
  logic [CHAN_W-1:0] accepted_channel;
  logic [GEN_W-1:0] accepted_gen;
  logic [EPOCH_W-1:0] accepted_epoch;
  logic accepted_last;
  logic current;
  expect_t entry;
  logic intg_pop;
  logic rec_pop;
  logic sec_issue;

  // Own copy of the fork state of the entry at the head
  logic head_need_q;
  logic head_intg_q;
  logic head_rec_q;
  intg_t head_taken_q;
  logic head_done;

  // Last record of each channel that went to the discriminator
  logic [NUM_CHANNELS-1:0] prev_valid_q;
  intg_t prev_q[NUM_CHANNELS];
  logic [EPOCH_W:0] intg_start;
  logic [EPOCH_W-1:0] intg_start_epoch;
  logic follows_prev;

  // Phase register writes per channel
  logic [NUM_CHANNELS-1:0] host_sec_hit;
  logic [NUM_CHANNELS-1:0] host_nh_hit;
  logic [NUM_CHANNELS-1:0] seq_sec_hit;
  logic [NUM_CHANNELS-1:0] seq_nh_hit;

  function automatic logic [EPOCH_W-1:0] end_of(logic [EPOCH_W-1:0] epoch);
    return (epoch == EPOCH_W'(EPOCHS_PER_FRAME - 1)) ? '0 : epoch + 1'b1;
  endfunction

  always_comb begin
    accept = 1'b0;
    accepted_channel = '0;
    accepted_gen = '0;
    accepted_epoch = '0;
    accepted_last = 1'b0;
    for (int unsigned e = 0; e < NUM_ENGINES; e++) begin
      if (psum_valid[e] && psum_ready[e]) begin
        accept = 1'b1;
        accepted_channel = psum[e].channel;
        accepted_gen = psum[e].gen;
        accepted_epoch = psum[e].epoch;
        accepted_last = psum[e].last;
      end
    end
  end

  assign current = accept && (accepted_gen == gen_model_q[accepted_channel]);
  assign entry = expect_t'{
          channel: accepted_channel,
          gen: accepted_gen,
          end_epoch: end_of(accepted_epoch),
          accepted: cycle_q
      };
  assign intg_pop = intg_valid && intg_ready;
  assign rec_pop = rec_valid && rec_ready;
  assign sym_pop = sym_valid && sym_ready;
  assign new_request = start_valid && (gen_model_q[start_channel] != start_gen);
  assign sec_issue = sec_req_valid && sec_req_ready;

  // Generation model, expected write-backs and records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_model_q <= '0;
      acked_q <= '0;
      intg_old_ok_q <= '0;
      sym_old_ok_q <= '0;
      prev_valid_q <= '0;
      writes_in_q <= 0;
      writes_out_q <= 0;
      records_in_q <= 0;
      records_out_q <= 0;
      cycle_q <= 0;
      outstanding_q <= 0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        queued_q[c] <= 0;
      end
    end else begin
      cycle_q <= cycle_q + 1;
      if (start_valid) begin
        gen_model_q[start_channel] <= start_gen;
        if (!(acked_q[start_channel] && (acked_gen_q[start_channel] == start_gen))) begin
          acked_q[start_channel] <= 1'b0;
        end
      end
      // A record already offered when its channel's start is requested may
      // still leave, since valid is never withdrawn
      if (intg_pop) begin
        intg_old_ok_q[intg.channel] <= 1'b0;
        prev_valid_q[intg.channel] <= 1'b1;
        prev_q[intg.channel] <= intg;
      end
      if (sym_pop) begin
        sym_old_ok_q[sym.channel] <= 1'b0;
      end
      if (new_request) begin
        intg_old_ok_q[start_channel] <= intg_valid && !intg_pop && (intg.channel == start_channel);
        sym_old_ok_q[start_channel]  <= sym_valid && !sym_pop && (sym.channel == start_channel);
      end
      if (dump_ack) begin
        acked_q[start_channel] <= 1'b1;
        acked_gen_q[start_channel] <= start_gen;
      end
      if (current) begin
        writes[writes_in_q%BOARD_DEPTH] <= entry;
        writes_in_q <= writes_in_q + 1;
        if (accepted_last) begin
          records[records_in_q%BOARD_DEPTH] <= entry;
          records_in_q <= records_in_q + 1;
        end
      end
      if (write_valid && !write_init) begin
        writes_out_q <= writes_out_q + 1;
      end
      if (queue_push || queue_overflow) begin
        records_out_q <= records_out_q + 1;
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        queued_q[c] <= queued_q[c] + int'(queue_push && (queue_record.channel == CHAN_W'(c))) -
            int'(head_leave && (head_channel == CHAN_W'(c))) -
            int'(queue_drop && (queue_drop_channel == CHAN_W'(c)));
      end
      outstanding_q <= outstanding_q + int'(sec_issue) - int'(sec_rsp_valid);
    end
  end

  // Fork at the head of the dump queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_need_q <= 1'b0;
      head_intg_q <= 1'b0;
      head_rec_q  <= 1'b0;
    end else if (load_valid && !queue_drop) begin
      head_need_q <= chan_cfg[load_channel].dump_rec_en;
      head_intg_q <= 1'b0;
      head_rec_q  <= 1'b0;
    end else if (head_leave) begin
      head_intg_q <= 1'b0;
      head_rec_q  <= 1'b0;
    end else begin
      head_intg_q <= head_intg_q || intg_pop;
      head_rec_q  <= head_rec_q || rec_pop;
    end
    if (intg_pop && !head_rec_q) begin
      head_taken_q <= intg;
    end else if (rec_pop && !head_intg_q) begin
      head_taken_q <= rec;
    end
  end

  assign head_done = (head_intg_q || intg_pop) && (!head_need_q || head_rec_q || rec_pop);

  a_fork_intg_once :
  assert property (@(posedge clk) disable iff (!rst_n) intg_valid |-> head_valid && !head_intg_q);

  a_fork_rec_once :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> head_valid && !head_rec_q);

  a_fork_rec_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> head_need_q);

  a_fork_offered :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |->
      (intg_valid || head_intg_q) && (rec_valid || head_rec_q || !head_need_q));

  a_fork_same_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rec_pop && head_intg_q |-> rec == head_taken_q) and
      (intg_pop && head_rec_q |-> intg == head_taken_q));

  a_fork_leave :
  assert property (@(posedge clk) disable iff (!rst_n) head_leave |-> head_valid && head_done);

  a_fork_leave_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && head_done |-> head_leave);

  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (rec_valid && !rec_ready) |=> rec_valid && $stable(
      rec
  ));

  a_rec_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rec_valid));

  a_rec_known :
  assert property (@(posedge clk) disable iff (!rst_n) rec_valid |-> !$isunknown(rec));

  a_no_old_dump_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_pop && acked_q[rec.channel] |-> rec.gen == acked_gen_q[rec.channel]);

  c_rec_before_intg :
  cover property (@(posedge clk) disable iff (!rst_n) rec_pop && !intg_pop && !head_intg_q);

  c_intg_before_rec :
  cover property (@(posedge clk) disable iff (!rst_n) intg_pop && !rec_pop && head_need_q);

  // Words in force. Unless an integration was lost or merged, each one runs on
  // the words and within the length that the previous dump of its channel put
  // in force.
  assign intg_start = {1'b0, intg.epoch} - (EPOCH_W + 1)'(intg.epochs);
  assign intg_start_epoch = intg_start[EPOCH_W] ?
      EPOCH_W'(intg_start + (EPOCH_W + 1)'(EPOCHS_PER_FRAME)) : EPOCH_W'(intg_start);
  assign follows_prev = prev_valid_q[intg.channel] && (prev_q[intg.channel].gen == intg.gen) &&
      (prev_q[intg.channel].epoch == intg_start_epoch) && !intg.lost && !intg.first;

  a_words_follow :
  assert property (@(posedge clk) disable iff (!rst_n) intg_pop && follows_prev |->
      (intg.in_force.b1c_freq == prev_q[intg.channel].in_force.next_b1c_freq) &&
      (intg.in_force.b1i_freq == prev_q[intg.channel].in_force.next_b1i_freq) &&
      (intg.epochs <= prev_q[intg.channel].in_force.next_epochs));

  c_words_follow :
  cover property (@(posedge clk) disable iff (!rst_n) intg_pop && follows_prev &&
      (intg.in_force.b1c_freq != prev_q[intg.channel].in_force.b1c_freq));

  // Phase registers: a sequencer write lands unless the host writes the same
  // register in that cycle, and the sequencer writes only valid offsets
  a_phase_wr_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(phase_wr_valid));

  a_phase_wr_known :
  assert property (@(posedge clk) disable iff (!rst_n) phase_wr_valid |-> !$isunknown(
      {phase_wr_channel, phase_wr_nh, phase_wr_phase_valid, phase_wr_offset}
  ));

  a_phase_wr_range :
  assert property (@(posedge clk) disable iff (!rst_n) phase_wr_valid |->
      (phase_wr_channel < CHAN_W'(NUM_CHANNELS)) && (!phase_wr_phase_valid ||
      (phase_wr_nh ? (phase_wr_offset <= SEC_OFFSET_W'(NH_OFFSET_MAX)) :
       (phase_wr_offset <= SEC_OFFSET_W'(SEC_OFFSET_MAX)))));

  // Writes of each channel's registers. The hits are kept at module level,
  // because Verilator mixes up nets declared inside a generate loop when
  // concurrent assertions read them.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      host_sec_hit[c] = host_sec_write && (host_channel == CHAN_W'(c));
      host_nh_hit[c]  = host_nh_write && (host_channel == CHAN_W'(c));
      seq_sec_hit[c]  = phase_wr_valid && !phase_wr_nh && (phase_wr_channel == CHAN_W'(c));
      seq_nh_hit[c]   = phase_wr_valid && phase_wr_nh && (phase_wr_channel == CHAN_W'(c));
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_phase
    a_sec_host :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && (host_sec_hit[c]) |=> (sec_valid[c] == $past(
        host_phase_valid
    )) && (sec_offset[c] == $past(
        host_sec_offset
    )));

    a_sec_seq :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && (seq_sec_hit[c] && !host_sec_hit[c]) |=>
        (sec_valid[c] == $past(
        phase_wr_phase_valid
    )) && (sec_offset[c] == $past(
        phase_wr_offset
    )));

    a_nh_host :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && (host_nh_hit[c]) |=> (nh_valid[c] == $past(
        host_phase_valid
    )) && (nh_offset[c] == $past(
        host_nh_offset
    )));

    a_nh_seq :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && (seq_nh_hit[c] && !host_nh_hit[c]) |=>
        (nh_valid[c] == $past(
        phase_wr_phase_valid
    )) && (nh_offset[c] == $past(
        phase_wr_offset[NH_OFFSET_W-1:0]
    )));

    a_phase_quiet :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n && (!host_sec_hit[c] && !host_nh_hit[c] && !seq_sec_hit[c] && !seq_nh_hit[c]) |=>
        $stable(
        sec_valid[c]
    ) && $stable(
        sec_offset[c]
    ) && $stable(
        nh_valid[c]
    ) && $stable(
        nh_offset[c]
    ));
  end

  // Partial sums: one taken at a time, only when offered
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    a_psum_known :
    assert property (@(posedge clk) disable iff (!rst_n) psum_valid[e] |-> !$isunknown(psum[e]));
  end

  a_psum_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(psum_ready));

  a_psum_offered :
  assert property (@(posedge clk) disable iff (!rst_n) (psum_ready & ~psum_valid) == '0);

  // Stale partial sums never reach the sums: each write-back is the next
  // current partial sum, in the order taken
  a_write_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !write_init |-> writes_out_q < writes_in_q);

  a_write_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_valid && !write_init && (writes_out_q < writes_in_q) |->
      (write_channel == writes[writes_out_q%BOARD_DEPTH].channel) &&
      (write_gen == writes[writes_out_q%BOARD_DEPTH].gen) &&
      (write_end_epoch == writes[writes_out_q%BOARD_DEPTH].end_epoch));

  a_write_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      (writes_out_q < writes_in_q) |->
      (cycle_q - writes[writes_out_q%BOARD_DEPTH].accepted) < MAX_LATENCY);

  // A record, queued or counted as lost, for each current last partial sum
  a_record_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push || queue_overflow |-> records_out_q < records_in_q);

  a_record_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_push || queue_overflow) && (records_out_q < records_in_q) |->
      (queue_record.channel == records[records_out_q%BOARD_DEPTH].channel) &&
      (queue_record.gen == records[records_out_q%BOARD_DEPTH].gen) &&
      (queue_record.epoch == records[records_out_q%BOARD_DEPTH].end_epoch));

  a_record_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      (records_out_q < records_in_q) |->
      (cycle_q - records[records_out_q%BOARD_DEPTH].accepted) < MAX_LATENCY);

  // The dump queue never overflows silently
  a_queue_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) queue_level <= LEVEL_W'(QUEUE_DEPTH));

  a_push_known :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !$isunknown(queue_record));

  a_push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push |-> queue_level < LEVEL_W'(QUEUE_DEPTH));

  a_overflow_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_overflow |-> queue_level == LEVEL_W'(QUEUE_DEPTH));

  a_overflow_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(queue_push && queue_overflow));

  a_overflow_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      dumpq_overflow == EVENT_INC_W'(queue_overflow));

  // Output handshakes
  a_intg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (intg_valid && !intg_ready) |=> intg_valid && $stable(
      intg
  ));

  a_sym_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (sym_valid && !sym_ready) |=> sym_valid && $stable(
      sym
  ));

  a_intg_known :
  assert property (@(posedge clk) disable iff (!rst_n) intg_valid |-> !$isunknown(intg));

  a_sym_known :
  assert property (@(posedge clk) disable iff (!rst_n) sym_valid |-> !$isunknown(sym));

  a_events_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {dumpq_overflow, stale_drop, intg_valid, sym_valid, psum_ready}
  ));

  // Secondary port
  a_sec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (sec_req_valid && !sec_req_ready) |=> sec_req_valid &&
      $stable(
      sec_req_entry
  ) && $stable(
      sec_req_chip
  ));

  a_sec_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) sec_rsp_valid |-> outstanding_q > 0);

  // Start handshake: one pulse while requested, and only once the channel
  // has no record left in the queue
  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n) dump_ack |-> start_valid);

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (dump_ack) |=> !dump_ack);

  a_ack_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      dump_ack |-> !(acked_q[start_channel] && (acked_gen_q[start_channel] == start_gen)));

  a_ack_drained :
  assert property (@(posedge clk) disable iff (!rst_n) dump_ack |-> queued_q[start_channel] == 0);

  // Nothing of an old run leaves once a start is requested, but for the
  // record on offer at that moment
  a_old_record_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      intg_pop && (intg.gen != gen_model_q[intg.channel]) |-> intg_old_ok_q[intg.channel]);

  a_old_symbol_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      sym_pop && (sym.gen != gen_model_q[sym.channel]) |-> sym_old_ok_q[sym.channel]);

  // Nothing of an old run leaves after the acknowledge
  a_no_old_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      intg_pop && acked_q[intg.channel] |-> intg.gen == acked_gen_q[intg.channel]);

  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) queue_overflow);

  c_stale :
  cover property (@(posedge clk) disable iff (!rst_n) stale_drop != '0);

  c_restart_ack :
  cover property (@(posedge clk) disable iff (!rst_n) dump_ack);

endmodule
