// Integrate-and-dump unit. It drains the engines' partial sums, wipes the
// secondary codes with the phases each partial sum is tagged with, and adds
// them into per-channel integrations that close on the partial sum marked
// last, and takes the NCO words of each integration from lnt_nco as it
// closes. Completed integrations wait in a 32-record queue, whose head goes to
// lnt_disc and, for channels with dump records enabled, to lnt_dma as well.
// Symbols have a queue of their own. A channel start is acknowledged once the
// channel's state is initialized and none of its records is left in the queue.
module lnt_dump
  import lnt_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    lnt_psum_if.sink       psum,
    lnt_intg_if.source     intg,
    lnt_intg_if.source     dump_rec,
    lnt_sym_if.source      sym,
    lnt_cfg_if.sink        cfg,
    lnt_reg_if.slave       reg_bus,
    lnt_phase_if.source    phase,
    lnt_phase_wr_if.sink   phase_wr,
    lnt_start_if.dump      start,
    lnt_chip_req_if.source sec_port,
    lnt_seqctl_if.sink     seqctl,
    lnt_words_if.sink      words,
    lnt_event_if.dump      events
);

  localparam int unsigned QUEUE_DEPTH = 32;
  localparam int unsigned SYM_DEPTH = 32;
  localparam int unsigned LEVEL_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned SYM_LEVEL_W = $clog2(SYM_DEPTH + 1);

  // Symbols that can still appear from partial sums already in the pipeline,
  // one for each of its ten stages
  localparam int unsigned SYM_RESERVE = 10;

  // Both record types begin with these fields
  typedef struct packed {
    logic [CHAN_W-1:0] channel;
    logic [GEN_W-1:0]  gen;
  } key_t;

  typedef enum logic [1:0] {
    START_IDLE  = 2'd0,
    START_INIT  = 2'd1,
    START_RUN   = 2'd2,
    START_DRAIN = 2'd3
  } start_state_e;

  logic [NUM_CHANNELS-1:0][GEN_W-1:0] channel_gen_q;
  logic [NUM_CHANNELS-1:0][GEN_W-1:0] channel_gen;

  start_state_e start_state_q;
  logic [CHAN_W-1:0] start_channel_q;
  logic [GEN_W-1:0] start_gen_q;
  mode_e start_mode_q;
  logic [SEC_ENTRY_W-1:0] start_sec_entry_q;
  logic acked_valid_q;
  logic [CHAN_W-1:0] acked_channel_q;
  logic [GEN_W-1:0] acked_gen_q;
  logic new_request;
  logic request_current;
  logic drained;
  logic init_accept;
  logic init_done;

  logic [MAX_EPOCHS-1:0] nh_code;
  logic [SEC_ENTRY_W-1:0] request_sec_entry;
  logic [LEVEL_W-1:0] start_queued;
  logic intg_push;
  intg_t intg_record;
  logic intg_full;
  logic [LEVEL_W-1:0] intg_level;
  logic intg_load_valid;
  key_t intg_load;
  logic [GEN_W-1:0] intg_load_gen;
  logic intg_load_rec_en;
  logic intg_load_drop;
  logic [NUM_CHANNELS-1:0][LEVEL_W-1:0] queued_q;

  // Head of the dump queue and its two branches
  logic head_valid;
  intg_t head_record;
  logic head_leave;
  logic rec_need_q;
  logic intg_done_q;
  logic rec_done_q;
  logic intg_take;
  logic rec_take;

  logic sym_push;
  sym_t sym_record;
  logic [SYM_LEVEL_W-1:0] sym_level;
  logic sym_room;
  logic sym_load_valid;
  key_t sym_load;
  logic [GEN_W-1:0] sym_load_gen;
  logic sym_load_drop;

  logic pipe_stale;
  logic queue_overflow;

  // Registers
  lnt_dump_regs #(
      .LEVEL_W(LEVEL_W)
  ) u_regs (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .reg_bus    (reg_bus),
      .phase_wr   (phase_wr),
      .queue_level(intg_level),
      .nh_code    (nh_code),
      .nh_valid   (phase.nh_valid),
      .nh_offset  (phase.nh_offset),
      .sec_valid  (phase.sec_valid),
      .sec_offset (phase.sec_offset)
  );

  assign phase.nh_code = nh_code;

  // Channel generations. The new one is taken as soon as a start is
  // requested, so old partial sums still queued are dropped from then on.
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      channel_gen_q <= '0;
    end else if (start.req_valid) begin
      channel_gen_q[start.req_channel] <= start.req_gen;
    end
  end

  // A record read from a queue in the cycle its channel's start is requested
  // already sees the new generation
  always_comb begin
    channel_gen = channel_gen_q;
    if (start.req_valid) begin
      channel_gen[start.req_channel] = start.req_gen;
    end
  end

  // Start handshake
  assign new_request = start.req_valid &&
      !(acked_valid_q && (acked_channel_q == start.req_channel) && (acked_gen_q == start.req_gen));
  assign request_current = start.req_valid && (start.req_channel == start_channel_q) &&
      (start.req_gen == start_gen_q);
  assign drained = (start_state_q == START_DRAIN) && (start_queued == '0);

  // The acknowledge is given in the cycle the channel is found drained, so a
  // request withdrawn by a stop is never acknowledged
  assign start.dump_ack = drained && request_current;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      start_state_q <= START_IDLE;
      acked_valid_q <= 1'b0;
    end else begin
      if (!start.req_valid) begin
        acked_valid_q <= 1'b0;
      end
      case (start_state_q)
        START_IDLE: begin
          if (new_request) begin
            start_state_q <= START_INIT;
          end
        end
        START_INIT: begin
          if (init_accept) begin
            start_state_q <= START_RUN;
          end
        end
        START_RUN: begin
          if (init_done) begin
            start_state_q <= START_DRAIN;
          end
        end
        START_DRAIN: begin
          if (drained) begin
            start_state_q <= START_IDLE;
          end
          if (start.dump_ack) begin
            acked_valid_q <= 1'b1;
          end
        end
        default: start_state_q <= START_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_core) begin
    if ((start_state_q == START_IDLE) && new_request) begin
      start_channel_q <= start.req_channel;
      start_gen_q <= start.req_gen;
      start_mode_q <= start.req_mode;
      start_sec_entry_q <= request_sec_entry;
    end
  end

  // Channel selects, by compare so that no read passes the end of an array
  always_comb begin
    request_sec_entry = '0;
    start_queued = '0;
    intg_load_gen = '0;
    intg_load_rec_en = 1'b0;
    sym_load_gen = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (start.req_channel == CHAN_W'(c)) begin
        request_sec_entry = cfg.chan[c].code_sec;
      end
      if (start_channel_q == CHAN_W'(c)) begin
        start_queued = queued_q[c];
      end
      if (intg_load.channel == CHAN_W'(c)) begin
        intg_load_gen = channel_gen[c];
        intg_load_rec_en = cfg.chan[c].dump_rec_en;
      end
      if (sym_load.channel == CHAN_W'(c)) begin
        sym_load_gen = channel_gen[c];
      end
    end
  end

  always_ff @(posedge clk_core) begin
    if (start.dump_ack) begin
      acked_channel_q <= start_channel_q;
      acked_gen_q <= start_gen_q;
    end
  end

  // Integration pipeline
  lnt_dump_accum u_accum (
      .clk           (clk_core),
      .rst_n         (rst_core_n),
      .psum          (psum),
      .channel_gen   (channel_gen_q),
      .init_valid    (start_state_q == START_INIT),
      .init_channel  (start_channel_q),
      .init_mode     (start_mode_q),
      .init_sec_entry(start_sec_entry_q),
      .init_accept   (init_accept),
      .init_done     (init_done),
      .nh_code       (nh_code),
      .reg_sec_valid (phase.sec_valid),
      .reg_sec_offset(phase.sec_offset),
      .single_epoch  (seqctl.single_epoch),
      .intg_push     (intg_push),
      .intg_record   (intg_record),
      .intg_full     (intg_full),
      .words_read    (words.read),
      .words_channel (words.channel),
      .words_parity  (words.parity),
      .words         (words.data),
      .sym_push      (sym_push),
      .sym_record    (sym_record),
      .sym_room      (sym_room),
      .chan_cfg      (cfg.chan),
      .stale_drop    (pipe_stale),
      .queue_overflow(queue_overflow),
      .sec_port      (sec_port)
  );

  // Dump queue. Records of an old generation are dropped as they leave the RAM.
  lnt_dump_queue #(
      .WIDTH($bits(intg_t)),
      .DEPTH(QUEUE_DEPTH),
      .KEY_W($bits(key_t))
  ) u_intg_queue (
      .clk       (clk_core),
      .rst_n     (rst_core_n),
      .push      (intg_push),
      .push_data (intg_record),
      .level     (intg_level),
      .load_valid(intg_load_valid),
      .load_key  (intg_load),
      .load_drop (intg_load_drop),
      .out_valid (head_valid),
      .out_ready (head_leave),
      .out_data  (head_record)
  );

  assign intg_full = intg_level == LEVEL_W'(QUEUE_DEPTH);
  assign intg_load_drop = intg_load_valid && (intg_load.gen != intg_load_gen);

  // Fork at the head. Each branch takes the entry once, in either order, and
  // the entry leaves when both are done. DUMP_REC_EN is read as the entry
  // moves to the head, so the dump record offer is never withdrawn.
  assign intg.valid = head_valid && !intg_done_q;
  assign intg.intg = head_record;
  assign dump_rec.valid = head_valid && rec_need_q && !rec_done_q;
  assign dump_rec.intg = head_record;

  assign intg_take = intg.valid && intg.ready;
  assign rec_take = dump_rec.valid && dump_rec.ready;
  assign head_leave = head_valid && (intg_done_q || intg_take) &&
      (!rec_need_q || rec_done_q || rec_take);

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      rec_need_q  <= 1'b0;
      intg_done_q <= 1'b0;
      rec_done_q  <= 1'b0;
    end else if (intg_load_valid && !intg_load_drop) begin
      rec_need_q  <= intg_load_rec_en;
      intg_done_q <= 1'b0;
      rec_done_q  <= 1'b0;
    end else if (head_leave) begin
      intg_done_q <= 1'b0;
      rec_done_q  <= 1'b0;
    end else begin
      intg_done_q <= intg_done_q || intg_take;
      rec_done_q  <= rec_done_q || rec_take;
    end
  end

  // Records of each channel in the dump queue
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      queued_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        queued_q[c] <= queued_q[c] +
            LEVEL_W'(intg_push && (intg_record.channel == CHAN_W'(c))) -
            LEVEL_W'(head_leave && (head_record.channel == CHAN_W'(c))) -
            LEVEL_W'(intg_load_drop && (intg_load.channel == CHAN_W'(c)));
      end
    end
  end

  // Symbol queue
  lnt_dump_queue #(
      .WIDTH($bits(sym_t)),
      .DEPTH(SYM_DEPTH),
      .KEY_W($bits(key_t))
  ) u_sym_queue (
      .clk       (clk_core),
      .rst_n     (rst_core_n),
      .push      (sym_push),
      .push_data (sym_record),
      .level     (sym_level),
      .load_valid(sym_load_valid),
      .load_key  (sym_load),
      .load_drop (sym_load_drop),
      .out_valid (sym.valid),
      .out_ready (sym.ready),
      .out_data  (sym.sym)
  );

  assign sym_load_drop = sym_load_valid && (sym_load.gen != sym_load_gen);
  assign sym_room = sym_level <= SYM_LEVEL_W'(SYM_DEPTH - SYM_RESERVE);

  // Events
  assign events.dumpq_overflow = EVENT_INC_W'(queue_overflow);
  assign events.stale_drop_dump = EVENT_INC_W'(pipe_stale) + EVENT_INC_W'(intg_load_drop) +
      EVENT_INC_W'(sym_load_drop);

endmodule
