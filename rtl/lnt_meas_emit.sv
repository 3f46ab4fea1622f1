// Record output of the measurement unit. It walks the mask of channels to
// report from the lowest up, reads each channel's latched state and combined
// delay from the RAMs, adds the tracking status and configuration of the
// moment and queues the record in a two-entry buffer. Reads are issued only
// against free buffer space, so one record per cycle leaves while the sink is
// ready.
module lnt_meas_emit
  import lnt_pkg::*;
  import lnt_meas_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Channels to report
    input  logic                    start,
    input  logic [NUM_CHANNELS-1:0] start_mask,
    input  logic [     INDEX_W-1:0] index,
    output logic                    idle,

    // RAM read ports, data one cycle after the enable
    output logic                     rd_enable,
    output logic        [CHAN_W-1:0] rd_channel,
    input  meas_entry_t              rd_entry,
    input  meas_delay_t              rd_delay,

    lnt_chstat_if.sink     chstat,
    lnt_cfg_if.sink        cfg,
    lnt_meas_rec_if.source rec
);

  localparam int unsigned BUFFER_DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(BUFFER_DEPTH + 1);

  logic [NUM_CHANNELS-1:0] pending_q;
  logic [CHAN_W-1:0] lowest;
  logic issue;
  logic inflight_q;
  logic [CHAN_W-1:0] inflight_channel_q;

  meas_rec_t record;
  mode_e inflight_mode;
  chan_state_e inflight_state;
  logic [TAG_W-1:0] inflight_tag;
  logic inflight_pll_locked;
  logic inflight_code_locked;
  logic inflight_sc_locked;
  logic [CN0_W-1:0] inflight_cn0;
  meas_rec_t buffer_q[BUFFER_DEPTH];
  logic write_ptr_q;
  logic read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic push;
  logic pop;
  logic [COUNT_W:0] committed;

  // Lowest pending channel
  always_comb begin
    lowest = '0;
    for (int unsigned c = NUM_CHANNELS; c > 0; c--) begin
      if (pending_q[c-1]) begin
        lowest = CHAN_W'(c - 1);
      end
    end
  end

  // Issue against the space left once the read in flight lands
  assign committed = (COUNT_W + 1)'(count_q) + (COUNT_W + 1)'(inflight_q) - (COUNT_W + 1)'(pop);
  assign issue = (pending_q != '0) && (committed < (COUNT_W + 1)'(BUFFER_DEPTH));

  assign rd_enable = issue;
  assign rd_channel = lowest;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      inflight_q <= 1'b0;
      inflight_channel_q <= '0;
    end else begin
      if (start) begin
        pending_q <= start_mask;
      end else if (issue) begin
        pending_q[lowest] <= 1'b0;
      end
      inflight_q <= issue;
      if (issue) begin
        inflight_channel_q <= lowest;
      end
    end
  end

  // Status and configuration select, by compare so that no read passes the
  // end of an array
  always_comb begin
    inflight_mode = MODE_OFF;
    inflight_state = STATE_IDLE;
    inflight_tag = '0;
    inflight_pll_locked = 1'b0;
    inflight_code_locked = 1'b0;
    inflight_sc_locked = 1'b0;
    inflight_cn0 = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (inflight_channel_q == CHAN_W'(c)) begin
        inflight_mode = chstat.mode[c];
        inflight_state = chstat.state[c];
        inflight_tag = cfg.chan[c].tag;
        inflight_pll_locked = chstat.pll_locked[c];
        inflight_code_locked = chstat.code_locked[c];
        inflight_sc_locked = chstat.sc_locked[c];
        inflight_cn0 = chstat.cn0[c];
      end
    end
  end

  // Record of the channel read last cycle
  always_comb begin
    record = '0;
    record.channel = inflight_channel_q;
    record.gen = rd_entry.gen;
    record.epoch = rd_entry.epoch;
    record.mode = inflight_mode;
    record.state = inflight_state;
    record.tag = inflight_tag;
    record.gap = cfg.gap;
    record.comb_valid = inflight_state == STATE_COHERENT;
    record.pll_locked = inflight_pll_locked;
    record.code_locked = inflight_code_locked;
    record.sc_locked = inflight_sc_locked;
    record.index = index;
    record.cn0 = inflight_cn0;
    record.code_frac = rd_entry.code_frac;
    record.code_tick = rd_entry.code_tick;
    record.b1c_phase = rd_entry.b1c_phase;
    record.b1c_cycles = rd_entry.b1c_cycles;
    record.b1i_phase = rd_entry.b1i_phase;
    record.b1i_cycles = rd_entry.b1i_cycles;
    record.comb_frac = rd_delay.frac;
    record.comb_int = rd_delay.whole;
    record.b1c_freq = rd_entry.b1c_freq;
    record.b1i_freq = rd_entry.b1i_freq;
  end

  // Output buffer
  assign push = inflight_q;
  assign pop  = rec.valid && rec.ready;

  always_ff @(posedge clk) begin
    if (push) begin
      buffer_q[write_ptr_q] <= record;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_q <= 1'b0;
      read_ptr_q <= 1'b0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= !write_ptr_q;
      end
      if (pop) begin
        read_ptr_q <= !read_ptr_q;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  assign rec.valid = count_q != '0;
  assign rec.rec = buffer_q[read_ptr_q];

  assign idle = (pending_q == '0) && !inflight_q && (count_q == '0);

endmodule
