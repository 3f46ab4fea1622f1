// Measurement unit. At each latched epoch it reads the 24 latch bank entries
// into its own RAM, releases the banks, and works out each channel's combined
// delay on the way in. Once the last delay is written it sends one record per
// active channel in channel order, if records were enabled at the epoch. The
// latch refuses an epoch while its banks or this unit are busy, and we count
// each refusal as an overrun.
module lnt_meas
  import lnt_pkg::*;
  import lnt_meas_pkg::*;
(
    input logic clk_core,
    input logic rst_core_n,

    lnt_latch_if.sink      latch,
    lnt_chstat_if.sink     chstat,
    lnt_cfg_if.sink        cfg,
    lnt_meas_rec_if.source rec,
    lnt_reg_if.slave       reg_bus,
    lnt_event_if.meas      events
);

  localparam logic [CHAN_W-1:0] CHANNEL_LAST = CHAN_W'(NUM_CHANNELS - 1);

  typedef enum logic [1:0] {
    MEAS_IDLE  = 2'd0,
    MEAS_COPY  = 2'd1,
    MEAS_DRAIN = 2'd2,
    MEAS_EMIT  = 2'd3
  } meas_state_e;

  meas_state_e state_q;
  logic working;
  logic busy;
  logic epoch_taken;
  logic enable;
  logic enable_q;
  logic [INDEX_W-1:0] index_q;

  logic [CHAN_W-1:0] copy_channel_q;
  logic [CHAN_W-1:0] return_channel_q;
  logic copy_last;
  logic return_last;
  logic [NUM_CHANNELS-1:0] active_q;
  logic done_q;
  meas_entry_t copy_entry;

  logic delay_valid;
  logic [CHAN_W-1:0] delay_channel;
  logic delay_last;
  meas_delay_t delay_value;

  logic emit_start;
  logic emit_idle;
  logic read_enable;
  logic [CHAN_W-1:0] read_channel;
  meas_entry_t read_entry;
  meas_delay_t read_delay;

  // Epoch acceptance. The latch only announces a set that it took while we
  // were idle, so every announced epoch is taken.
  assign working = state_q != MEAS_IDLE;
  assign busy = working || latch.pending;
  assign epoch_taken = latch.epoch;
  assign latch.reader_busy = working;

  // Control
  assign copy_last = copy_channel_q == CHANNEL_LAST;
  assign return_last = return_channel_q == CHANNEL_LAST;
  assign emit_start = (state_q == MEAS_DRAIN) && delay_valid && delay_last && enable_q &&
      (active_q != '0);

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      state_q <= MEAS_IDLE;
      enable_q <= 1'b0;
      index_q <= '0;
      copy_channel_q <= '0;
    end else begin
      case (state_q)
        MEAS_IDLE: begin
          if (epoch_taken) begin
            state_q <= MEAS_COPY;
            enable_q <= enable;
            index_q <= latch.epoch_index;
            copy_channel_q <= '0;
          end
        end
        MEAS_COPY: begin
          copy_channel_q <= copy_channel_q + 1'b1;
          if (copy_last) begin
            state_q <= MEAS_DRAIN;
          end
        end
        MEAS_DRAIN: begin
          if (delay_valid && delay_last) begin
            state_q <= emit_start ? MEAS_EMIT : MEAS_IDLE;
          end
        end
        MEAS_EMIT: begin
          if (emit_idle) begin
            state_q <= MEAS_IDLE;
          end
        end
        default: begin
          state_q <= MEAS_IDLE;
        end
      endcase
    end
  end

  // Bank reads, one channel a cycle
  assign latch.rd_en = state_q == MEAS_COPY;
  assign latch.rd_channel = copy_channel_q;

  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      return_channel_q <= '0;
      active_q <= '0;
      done_q <= 1'b0;
    end else begin
      if (latch.rd_en) begin
        return_channel_q <= latch.rd_channel;
      end
      if (latch.rd_valid) begin
        active_q[return_channel_q] <= latch.rd_data.active;
      end
      done_q <= latch.rd_valid && return_last;
    end
  end

  // The banks go back after the last read
  assign latch.done = done_q;

  // Latched state
  always_comb begin
    copy_entry = '{
        gen: latch.rd_data.gen,
        epoch: latch.rd_data.epoch,
        code_tick: latch.rd_data.code_tick,
        code_frac: latch.rd_data.code_frac,
        b1c_phase: latch.rd_data.b1c_phase,
        b1c_cycles: latch.rd_data.b1c_cycles,
        b1c_freq: latch.rd_data.b1c_freq,
        b1i_phase: latch.rd_data.b1i_phase,
        b1i_cycles: latch.rd_data.b1i_cycles,
        b1i_freq: latch.rd_data.b1i_freq
    };
  end

  lnt_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(meas_entry_t))
  ) u_entry_ram (
      .wr_clk   (clk_core),
      .wr_enable(latch.rd_valid),
      .wr_addr  (return_channel_q),
      .wr_data  (copy_entry),
      .rd_clk   (clk_core),
      .rd_enable(read_enable),
      .rd_addr  (read_channel),
      .rd_data  (read_entry)
  );

  // Combined delay
  lnt_meas_delay u_delay (
      .clk         (clk_core),
      .rst_n       (rst_core_n),
      .in_valid    (latch.rd_valid),
      .in_channel  (return_channel_q),
      .in_last     (return_last),
      .in_epoch    (latch.rd_data.epoch),
      .in_tick     (latch.rd_data.code_tick),
      .in_frac     (latch.rd_data.code_frac),
      .in_b1c_phase(latch.rd_data.b1c_phase),
      .in_b1i_phase(latch.rd_data.b1i_phase),
      .out_valid   (delay_valid),
      .out_channel (delay_channel),
      .out_last    (delay_last),
      .out_delay   (delay_value)
  );

  lnt_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(meas_delay_t))
  ) u_delay_ram (
      .wr_clk   (clk_core),
      .wr_enable(delay_valid),
      .wr_addr  (delay_channel),
      .wr_data  (delay_value),
      .rd_clk   (clk_core),
      .rd_enable(read_enable),
      .rd_addr  (read_channel),
      .rd_data  (read_delay)
  );

  // Records
  lnt_meas_emit u_emit (
      .clk       (clk_core),
      .rst_n     (rst_core_n),
      .start     (emit_start),
      .start_mask(active_q),
      .index     (index_q),
      .idle      (emit_idle),
      .rd_enable (read_enable),
      .rd_channel(read_channel),
      .rd_entry  (read_entry),
      .rd_delay  (read_delay),
      .chstat    (chstat),
      .cfg       (cfg),
      .rec       (rec)
  );

  // Registers
  lnt_meas_regs u_regs (
      .clk        (clk_core),
      .rst_n      (rst_core_n),
      .reg_bus    (reg_bus),
      .busy       (busy),
      .epoch_taken(epoch_taken),
      .enable     (enable)
  );

  // Events
  always_ff @(posedge clk_core) begin
    if (!rst_core_n) begin
      events.meas_overrun <= '0;
      events.meas_epoch   <= 1'b0;
    end else begin
      events.meas_overrun <= EVENT_INC_W'(latch.missed);
      events.meas_epoch   <= epoch_taken;
    end
  end

endmodule
